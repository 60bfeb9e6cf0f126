"""Random ready and valid gaps on every AXI channel, with swaps."""

import targets

SEED = 317


def build(test):
    test.memory.update(read_latency=(5, 80), write_latency=(5, 80), aw_ready=0.4, w_ready=0.5,
                       ar_ready=0.4, r_valid=0.5, b_valid=0.5, out_of_order=1)
    cycle = test.start()
    words = test.binned_words(300)
    traffic = [words[int(i)] for i in test.rng.integers(0, len(words), 1500)]
    end = test.traffic(cycle, traffic)

    # One swap in the middle, then both frames closed
    done = test.swap(cycle + 600)
    test.wait_closed(done, 0, wait=False)
    test.disable(end + 500)
    test.wait_closed(0, 1)
    test.snapshot(0)
    test.read_counters(0)
    test.finish()


def measure(run, build, inputs):
    return [targets.closed_frames(run)]
