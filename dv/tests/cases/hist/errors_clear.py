"""Error responses to a clear, which leaves the bank dirty until a clean clear."""

import targets
from thy_hist_model import CLEAN, DIRTY

SEED = 277
EMULATE = False


def build(test):
    done = test.configure()
    base = test.base(1)
    limit = 2 * test.clear_cycles() + 200
    test.errors.append(("B", 0, done + limit, base + 0x100, base + 0x1100))
    test.clear(done)
    test.wait_state(0, 0, CLEAN, limit, wait=False)
    test.wait_state(0, 1, DIRTY, limit, wait=limit)
    test.snapshot(0)
    test.read_counters(0, banks=())
    test.read(0, "STATUS")
    test.read(0, "IRQ_STATUS")

    # Clear again once the error window has passed, then run a frame in bank 1
    test.clear(done + limit + 10, (1,))
    cycle = test.enable(test.wait_clean(0, (1,)), 1) + 2
    end = test.traffic(cycle, test.binned_words(100), gaps=(0, 2))
    test.close_frame(end + 300, 1)
    test.finish()


def measure(run, build, inputs):
    errors = targets.counter_reads(inputs, "CLEAR_ERRORS")
    verdict = "PASS" if errors and errors[0] == 1 else "FAIL"
    return [targets.closed_frames(run), f"{verdict} CNT_CLEAR_ERRORS read {errors}, one clear "
            "ended with an error"]
