"""Read errors in bank 0 flag bank 0 only."""

import targets
import thy_hist_model as model

SEED = 407
EMULATE = False


def build(test):
    # Answer every read of bank 0 with SLVERR from the first record on
    test.memory.update(read_latency=(20, 60), write_latency=(20, 60))
    cycle = test.start()
    base = test.base(0)
    test.errors.append(("R", cycle, 1 << 40, base, base + test.size()))
    end = test.traffic(cycle, test.binned_words(200), gaps=(0, 2))

    # Close the frame and read the error bits
    test.close_frame(end + 500, 0)
    test.read(0, "STATUS")
    test.read(0, "IRQ_STATUS")
    test.finish()


def measure(run, build, inputs):
    status = [access.rdata for access in inputs.accesses
              if not access.write and access.address == model.REG["STATUS"]]
    lost = targets.counter_reads(inputs, "LOST", 0)
    flags = [(value >> model.PKG["STATUS_ERROR0"] & 1, value >> model.PKG["STATUS_ERROR1"] & 1)
             for value in status[-1:]]
    verdict = "PASS" if flags == [(1, 0)] and lost and lost[-1] > 0 else "FAIL"
    return [targets.closed_frames(run),
            f"{verdict} error bits of banks 0 and 1 after the close {flags}, LOST read {lost}"]
