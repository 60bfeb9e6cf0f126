"""Swaps that wait for the standby bank, overruns, and CLEAR refused on busy banks."""

import targets

SEED = 293


def build(test):
    cycle = test.start()
    words = test.binned_words(300)
    count = int(3000 * min(1.0, 2 * test.random_rate()))
    traffic = [words[int(i)] for i in test.rng.integers(0, len(words), count)]
    test.traffic(cycle, traffic, gaps=(0, 3))

    # Swap to bank 1, and try to clear the draining and the active bank
    done = test.swap(cycle + 300)
    test.clear(done, (0,))
    test.clear(0, (1,))
    test.wait_closed(0, 0)

    # Clear bank 0 and ask for a swap while it clears, then again
    at = test.apb_free + 10
    test.clear(at - 1, (0,))
    test.frame(at + 5)
    test.swap(at + 20)
    test.frame(at + 60)
    test.read(at + 80, "STATUS")
    test.note(f"clear at {at}, pending swap from {at + 5}, overruns at {at + 20} and {at + 60}")
    test.wait_clean(0, (0,), loaded=True)

    # Back in bank 0, close both frames
    test.disable(test.apb_free + 200)
    test.wait_closed(0, 0)
    test.snapshot(0)
    test.read_counters(0)
    test.finish()


def measure(run, build, inputs):
    held = targets.counter_reads(inputs, "HELD_CYCLES")
    overruns = targets.counter_reads(inputs, "OVERRUNS")
    verdict = "PASS" if held and held[-1] > 0 and overruns == [2] else "FAIL"
    return [targets.closed_frames(run),
            f"{verdict} held cycles {held}, overruns {overruns}"]
