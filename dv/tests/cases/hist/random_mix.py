"""Source records with swaps, snapshots and register reads at random points."""

import targets

SEED = 331


def build(test):
    test.memory.update(read_latency=(10, 120), write_latency=(10, 120), out_of_order=1,
                       aw_ready=0.8, w_ready=0.8, ar_ready=0.8)
    cycle = test.start()
    words = test.source(1500, delayed=0.2)
    end = test.traffic(cycle, words, gaps=(0, 4))

    # Snapshots and reads while traffic runs
    at = cycle + 50
    bank = 0
    for number in range(4):
        at += int(test.rng.integers(200, 600))
        test.snapshot(at)
        test.read_counters(0, banks=(bank,))
        test.read(0, "STATUS")
    at += 200
    if test.rng.integers(0, 2):
        test.frame(at)
    else:
        test.swap(at)
    test.wait_closed(at + 2, 0, wait=False)
    test.snapshot(0)
    test.read_counters(0)
    test.disable(end + 400)
    test.wait_closed(0, 1)
    test.snapshot(0)
    test.read_counters(0)
    test.finish()


def measure(run, build, inputs):
    return [targets.closed_frames(run)]
