"""IRQ_STATUS bits kept through other writes and cleared one at a time."""

import targets

SEED = 409


def build(test):
    # Write IRQ_ENABLE with the clean bits set, which must leave IRQ_STATUS alone
    cycle = test.start()
    test.write(cycle, "IRQ_ENABLE", 0x0C)
    test.read(0, "IRQ_STATUS")

    # Clear bank 0's clean bit alone
    test.write(0, "IRQ_STATUS", 0x04)
    test.read(0, "IRQ_STATUS")

    # Close a frame, then clear every bit
    end = test.traffic(cycle, test.binned_words(100), gaps=(0, 3))
    test.close_frame(end + 300, 0)
    test.read(0, "IRQ_STATUS")
    test.write(0, "IRQ_STATUS", 0x7F)
    test.read(0, "IRQ_STATUS")
    test.finish()


def measure(run, build, inputs):
    return [targets.closed_frames(run)]
