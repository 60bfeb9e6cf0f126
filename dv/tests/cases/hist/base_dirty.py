"""Base and size writes make banks dirty, and CLEAR checks alignment and overlap."""

import targets

SEED = 229

BANK_REGISTERS = (("BANK0_BASE_LO", (0,)), ("BANK0_BASE_HI", (0,)), ("BANK1_BASE_LO", (1,)),
                  ("BANK1_BASE_HI", (1,)), ("BANK_SIZE_LO", (0, 1)), ("BANK_SIZE_HI", (0, 1)))


def build(test):
    done = test.configure()
    test.clear(done)
    test.wait_clean(0)

    # Each register written with its own value after a clear, then ENABLE refused
    for name, banks in BANK_REGISTERS:
        test.set(0, name, test.regs[name])
        test.read(0, "STATUS")
        test.enable(0, banks[0])
        test.read(0, "STATUS")
        test.ctrl = (0, 0, 1, 1)
        test.clear(0, banks)
        test.wait_clean(0, banks)

    # CLEAR refused with a misaligned base and with overlapping banks
    base = test.base(0)
    size = test.size()
    test.set(0, "BANK0_BASE_LO", (base + 0x810) & 0xFFFFFFFF)
    test.clear(0, (0,))
    test.clear(0, (1,))
    test.set(0, "BANK0_BASE_LO", base & 0xFFFFFFFF)
    test.set(0, "BANK1_BASE_LO", (base + size // 2) & 0xFFFFFFFF)
    test.set(0, "BANK1_BASE_HI", base >> 32)
    test.clear(0, (1,))
    test.read(0, "STATUS")

    # Put bank 1 back, clear both and run a frame
    test.set(0, "BANK1_BASE_LO", (base + 2 * size) & 0xFFFFFFFF)
    test.clear(0)
    done = test.wait_clean(0)
    cycle = test.enable(done, 0) + 2
    end = test.traffic(cycle, test.binned_words(60), gaps=(0, 2))
    test.close_frame(end + 200, 0)
    test.finish()


def measure(run, build, inputs):
    return [targets.closed_frames(run)]
