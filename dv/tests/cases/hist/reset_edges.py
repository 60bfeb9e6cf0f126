"""Resets in the middle of a swap, and every port used in the first cycle after reset."""

import targets

SEED = 313


def build(test):
    cycle = test.start()
    words = test.binned_words(200)
    test.traffic(cycle, words[:80], gaps=(0, 1))

    # Swap to bank 1, clear bank 0 and ask for a swap while it clears, then reset
    done = test.swap(cycle + 40)
    test.wait_closed(done, 0)
    at = test.apb_free + 10
    test.clear(at - 1, (0,))
    test.frame(at + 5)
    test.reset(at + 40, 3)
    end = at + 42

    # APB setup at the last reset edge, a record and a frame pulse one cycle later
    test.apb_free = end
    test.read(end, "ID")
    test.record(end + 1, words[80])
    test.frame(end + 1)
    test.note(f"reset from {at + 40} to {end}")

    # Run again from scratch, away from the discarded record
    cycle = test.start(end + 200)
    last = test.traffic(cycle, words[81:], gaps=(0, 2))
    test.close_frame(last + 300, 0)
    test.finish()


def measure(run, build, inputs):
    end = inputs.resets[-1][1]
    takes = [cycle for cycle, _ in inputs.takes if cycle > end]
    reads = [access.cycle for access in inputs.accesses if access.cycle > end]
    verdict = "PASS" if takes and takes[0] == end + 2 and reads and reads[0] == end + 2 else "FAIL"
    return [targets.closed_frames(run),
            f"{verdict} first record taken at {takes[:1]}, first access at {reads[:1]}, "
            f"reset ended at {end}"]
