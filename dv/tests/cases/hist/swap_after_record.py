"""One record, then a swap or a disable in the next cycle."""

import targets

SEED = 211


def build(test):
    cycle = test.start()
    first, second = test.binned_words(2)

    # Swap from the frame pin in the cycle after the record
    at = cycle + 40
    test.record(at, first)
    test.frame(at + 1)
    test.note(f"record at {at}, frame pulse at {at + 1}")

    # Clear bank 0 once it closes, then disable in the cycle after a record into bank 1
    test.wait_closed(at + 4, 0)
    test.clear(0, (0,))
    test.wait_clean(0, (0,))
    at = test.apb_free + 20
    test.record(at, second)
    test.disable(at)
    test.note(f"record at {at}, ENABLE cleared at {at + 1}")
    test.wait_closed(0, 1, wait=False)
    test.snapshot(0)
    test.read_counters(0)
    test.finish()


def measure(run, build, inputs):
    lines = [targets.closed_frames(run)]
    counts = [len(frame.words) for frame in run.frames]
    verdict = "PASS" if counts[:2] == [1, 1] else "FAIL"
    lines.append(f"{verdict} records per frame {counts}, expected one in each of the first two")
    return lines
