"""A B and an R whose ID has nothing outstanding."""

import targets
from thy_hist_model import counter_address

SEED = 281
EMULATE = False


def build(test):
    cycle = test.start()
    end = test.traffic(cycle, test.binned_words(80), gaps=(0, 2))
    test.close_frame(end + 300, 0)

    # Strays once the first frame is compared
    at = test.apb_free + 100
    ident = test.build.pending + int(test.rng.integers(0, 127 - test.build.pending))
    test.strays.append((at, "B", ident))
    test.strays.append((at + 40, "R", 126))
    test.snapshot(at + 200)
    test.read(0, counter_address("PROTOCOL_ERRORS"))
    test.read(0, "STATUS")
    test.read(0, "IRQ_STATUS")
    test.finish()


def measure(run, build, inputs):
    errors = targets.counter_reads(inputs, "PROTOCOL_ERRORS")
    verdict = "PASS" if errors and errors[-1] == 2 else "FAIL"
    return [targets.closed_frames(run), f"{verdict} CNT_PROTOCOL_ERRORS read {errors}"]
