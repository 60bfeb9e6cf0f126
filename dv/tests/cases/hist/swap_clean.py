"""Swaps at random points under full-rate traffic, from CTRL.SWAP and the frame pin."""

import targets

SEED = 283
SWAPS = 6


def build(test):
    if test.build.name == "default":
        test.memory.update(read_latency=(100, 100), write_latency=(100, 100))
    cycle = test.start()
    words = test.binned_words(400)
    plan = test.drain_plan() + test.clear_cycles(loaded=True)
    rate = min(0.6, 2 * test.random_rate())
    count = int(rate * (SWAPS + 1) * plan)
    traffic = [words[int(i)] for i in test.rng.integers(0, len(words), count)]
    test.traffic(cycle, traffic, rate=rate)

    # Swap, wait for the old bank to close, clear it, and swap again at a random point
    at = cycle + 500
    bank = 0
    for number in range(SWAPS):
        if number % 2:
            test.frame(at)
        else:
            test.swap(at - 1)
        test.note(f"swap {number + 1} at {at}")
        test.wait_closed(at + 2, bank, wait=False)
        test.clear(0, (bank,))
        test.wait_clean(0, (bank,), loaded=True, wait=False)
        bank = 1 - bank
        at += plan + int(test.rng.integers(0, 300))
    test.disable(at)
    test.wait_closed(0, bank, wait=False)
    test.snapshot(0)
    test.read_counters(0)
    test.finish()


def measure(run, build, inputs):
    held = targets.counter_reads(inputs, "HELD_CYCLES")
    swaps = targets.counter_reads(inputs, "SWAPS")
    verdict = "PASS" if held == [0] and swaps == [SWAPS] else "FAIL"
    return [targets.closed_frames(run),
            f"{verdict} {swaps} swaps with {held} held cycles, every standby bank clean"]
