"""Error responses on table writes to part of a bank, after its clear."""

import targets

SEED = 271
EMULATE = False


def build(test):
    test.memory.update(read_latency=(20, 60), write_latency=(20, 60))
    cycle = test.start()
    base = test.base(0)
    test.errors.append(("B", cycle, 1 << 40, base + test.size() // 2, base + test.size()))
    end = test.traffic(cycle, test.binned_words(400), gaps=(0, 1))
    test.close_frame(end + 500, 0)
    test.read(0, "IRQ_STATUS")
    test.finish()


def measure(run, build, inputs):
    lost = targets.counter_reads(inputs, "LOST", 0)
    verdict = "PASS" if lost and lost[-1] > 0 else "FAIL"
    return [targets.closed_frames(run), f"{verdict} LOST read {lost}"]
