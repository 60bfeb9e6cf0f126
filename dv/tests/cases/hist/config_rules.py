"""Configuration writes while enabled or busy, and the joint rules in every order."""

import itertools

import targets
from thy_hist_model import CONFIG

SEED = 311


def build(test):
    cycle = test.start(BANK_SIZE_LO=4096, BANK_SIZE_HI=0)
    words = test.binned_words(200)
    test.traffic(cycle, [words[i % 200] for i in range(600)], gaps=(0, 1))

    # Every configuration register, table write and CTRL field change refused while enabled
    for name in CONFIG:
        test.write(cycle, name, test.regs[name])
    test.write(0, "MODULE_WRITE", 0)
    test.write(0, "PLANE_DATA", 0)
    for bit in (1, 2, 3):
        test.write(0, "CTRL", test.ctrl_word(*test.ctrl) ^ 1 << bit)
    test.read(0, "CTRL")
    for name in ("ANGLES", "RADIAL", "BANK0_BASE_LO"):
        test.read(0, name)

    # Refused while draining too, then taken once idle
    test.disable(0)
    test.write(0, "RADIAL", test.regs["RADIAL"])
    test.wait_closed(0, 0)
    test.wait_idle(0)
    test.set(test.traffic_end + 200, "RADIAL", test.regs["RADIAL"])

    # Break all four joint rules, then repair them in every order
    good = {name: test.regs[name] for name in ("BANK0_BASE_LO", "BANK1_BASE_LO",
                                               "ANGLE_STRIDE")}
    repairs = {
        "ALIGN": [("BANK0_BASE_LO", good["BANK0_BASE_LO"])],
        "OVERLAP": [("BANK1_BASE_LO", good["BANK1_BASE_LO"])],
        "STRIDE": [("ANGLE_STRIDE", good["ANGLE_STRIDE"])],
        "BANK": [],
    }
    for order in itertools.permutations(repairs):
        test.set(0, "BANK0_BASE_LO", good["BANK0_BASE_LO"] + 0x800)
        test.set(0, "BANK1_BASE_HI", test.regs["BANK0_BASE_HI"])
        test.set(0, "BANK1_BASE_LO", good["BANK0_BASE_LO"])
        test.set(0, "ANGLE_STRIDE", good["ANGLE_STRIDE"] + 1)
        test.write(0, "CTRL", test.ctrl_word(1, 0, 1, 1))
        test.read(0, "STATUS")
        fixed = set()
        clean = False
        for rule in order:
            for name, value in repairs[rule]:
                test.set(0, name, value)
            if rule == "ALIGN":
                clean = False
            if rule == "OVERLAP":
                test.set(0, "BANK1_BASE_HI", 0x20)
            if rule == "BANK":
                test.clear(0, (0,))
                if aligned(test):
                    test.wait_clean(0, (0,))
                    clean = True
            fixed.add(rule)
            test.write(0, "CTRL", test.ctrl_word(1, 0, 1, 1))
            test.read(0, "STATUS")
        enabled = clean and len(fixed) == 4
        if not enabled:
            test.clear(0, (0,))
            test.wait_clean(0, (0,))
            test.write(0, "CTRL", test.ctrl_word(1, 0, 1, 1))
        test.write(0, "CTRL", test.ctrl_word(0, 0, 1, 1))
        test.wait_closed(0, 0, wait=100)
    test.snapshot(0)
    test.read_counters(0)
    test.finish()


def aligned(test):
    bases = (test.base(0), test.base(1))
    size = test.size()
    if any(value % 4096 or not value for value in bases + (size,)):
        return False
    return bases[0] + size <= bases[1] or bases[1] + size <= bases[0]


def measure(run, build, inputs):
    refused = sum(1 for access in inputs.accesses if access.write and access.pslverr)
    return [targets.closed_frames(run), f"PASS {refused} writes refused"]
