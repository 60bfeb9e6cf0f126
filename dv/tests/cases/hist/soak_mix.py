"""Segments of mixed traffic, swaps, snapshots and resets on random memory timing."""

import targets

SEED = 353
SEGMENTS = 3


def build(test):
    rng = test.rng
    test.memory.update(read_latency=(5, 150), write_latency=(5, 150),
                       aw_ready=0.7, w_ready=0.8, ar_ready=0.7, r_valid=0.8, b_valid=0.8,
                       out_of_order=int(rng.integers(0, 2)))
    cycle = test.start(bank=int(rng.integers(0, 2)))
    bank = test.ctrl[1]
    for segment in range(SEGMENTS):
        words = test.binned_words(150) + test.source(100, delayed=0.3)
        rng.shuffle(words)
        traffic = [words[int(i)] for i in rng.integers(0, len(words), 600)]
        end = test.traffic(cycle, traffic, gaps=(0, 3))

        # A snapshot and a swap part way, the old bank cleared again
        test.snapshot(cycle + int(rng.integers(50, 300)))
        test.read_counters(0, banks=(bank,))
        at = test.apb_free + int(rng.integers(20, 200))
        if rng.integers(0, 2):
            test.frame(at)
        else:
            test.swap(at - 1)
        test.wait_closed(at + 2, bank, wait=False)
        test.clear(0, (bank,))
        bank = 1 - bank

        # End the segment with a reset in flight or a closed frame
        if segment < SEGMENTS - 1 and rng.integers(0, 2):
            test.reset(max(end, test.apb_free) + int(rng.integers(0, 40)), 4)
            cycle = test.start(test.apb_free + 200, bank=int(rng.integers(0, 2)))
            bank = test.ctrl[1]
        else:
            test.wait_clean(0, (1 - bank,), loaded=True, wait=False)
            test.close_frame(max(end, test.apb_free) + 300, bank)
            test.clear(0, (bank,))
            done = test.wait_clean(0)
            bank = int(rng.integers(0, 2))
            cycle = test.enable(done, bank) + 2
    test.close_frame(test.apb_free + 100, bank)
    test.finish()


def measure(run, build, inputs):
    return [targets.closed_frames(run)]
