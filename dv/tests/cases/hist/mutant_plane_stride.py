"""A plane stride past 64 KiB, with planes outermost in the bank."""

import targets

SEED = 405
PLANES_KEPT = 3


def build(test):
    # Keep angles, TOF and kinds dense below a plane stride whose upper half is not zero
    done = test.configure()
    angle = test.regs["ANGLE_STRIDE"]
    tof = test.layout.angles * angle
    kind = test.layout.tof_bins * tof
    plane = 0x10000 + 2 * kind
    size = -(-PLANES_KEPT * plane // 4096) * 4096
    for name, value in (("TOF_STRIDE", tof), ("KIND_STRIDE", kind), ("PLANE_STRIDE", plane),
                        ("BANK_SIZE_LO", size), ("BANK_SIZE_HI", 0)):
        done = test.set(done, name, value)

    # Clear both banks, enable bank 0 and offer records that bin in the first planes
    test.clear(done)
    cycle = test.enable(test.wait_clean(done), 0) + 2
    end = test.traffic(cycle, test.binned_words(400), gaps=(0, 2))
    test.close_frame(end + 300, 0)
    test.finish()


def measure(run, build, inputs):
    planes = set()
    for frame in run.frames:
        if frame.words:
            bins = frame.evaluate()
            planes |= {int(plane) for plane, cause in zip(bins["plane"], bins["cause"]) if cause == 0}
    planes = sorted(planes)
    verdict = "PASS" if any(plane > 0 for plane in planes) else "FAIL"
    return [targets.closed_frames(run), f"{verdict} planes binned {planes}"]
