"""Random-bin records per cycle while the other bank clears, and the clear's rate."""

import targets
from target_random import RECORDS, layout

SEED = 349
BUILDS = ("default",)


def build(test):
    test.memory.update(read_latency=(100, 100), write_latency=(100, 100), out_of_order=1)
    shape = layout(test.build)
    done = test.configure(layout=shape, TOF_SCALE=0, TOF_CENTER=0)
    test.clear(done, (0,))
    cycle = test.enable(test.wait_clean(0, (0,)), 0, delayed=0) + 2

    # Clear bank 1 as the records start
    test.clear(cycle, (1,))
    words = test.binned_words(RECORDS + 2000, delayed=0.0)
    end = test.traffic(cycle + 20, words)
    test.close_frame(end + 2000, 0)
    bursts = test.size() // 256
    finish = cycle + int(bursts * 24 * 1.05) + 2000
    test.wait_clean(0, (1,), loaded=True, wait=max(100, finish - test.apb_free))
    test.finish()


def measure(run, build, inputs):
    lines = [targets.closed_frames(run)]
    clear = [c for c in run.clears if c["bank"] == 1]
    if not clear or clear[0]["end"] is None:
        return lines + ["FAIL the clear of bank 1 did not finish"]
    start, end = clear[0]["start"], clear[0]["end"]
    inside = [index for index, (cycle, _) in enumerate(inputs.takes) if start <= cycle <= end]
    count = min(len(inside), RECORDS)
    rate, first, last = targets.take_rate(inputs.takes, inside[0] if inside else 0, count)
    lines.append(targets.rate_line("random bins with a clear running", rate if count == RECORDS
                                   else None, 0.25, first, last, RECORDS))
    lines += targets.clears(run, most_per_burst=24)
    return lines
