"""Bins of the default scanner against double precision."""

import numpy as np

import geometry as floats
import scanner as scanners
import source as sources
import targets

SEED = 241
BUILDS = ("default", "wide", "odd", "small")
RECORDS = 4000


def layout(build):
    return scanners.Layout(ring_mm=12.8, bin_bytes=build.bin_bytes)


def build(test):
    # Angles and radials first, then radials, TOF and planes, one bank each
    shape = layout(test.build)
    row = shape.radial * shape.bin_bytes
    tof = row
    plane = shape.tof_bins * tof
    size = -(-max(shape.angles * row, shape.planes * plane) // 4096) * 4096
    done = test.configure(layout=shape, ANGLE_STRIDE=row, PLANE_STRIDE=0, TOF_STRIDE=0,
                          KIND_STRIDE=0, BANK_SIZE_LO=size, BANK_SIZE_HI=0,
                          BANK1_BASE_LO=size, BANK1_BASE_HI=0x10)
    test.clear(done)
    cycle = test.enable(test.wait_clean(0), 0, delayed=0) + 2
    words = test.source(RECORDS, delayed=0.0)
    end = test.traffic(cycle, words)
    test.disable(end + 300)
    test.wait_closed(0, 0)
    for name, value in (("ANGLE_STRIDE", 0), ("TOF_STRIDE", tof), ("PLANE_STRIDE", plane)):
        test.set(0, name, value)
    cycle = test.enable(test.wait_idle(0), 1, delayed=0) + 2
    end = test.traffic(cycle, words)
    test.close_frame(end + 300, 1)
    test.finish()


def measure(run, build, inputs):
    lines = [targets.closed_frames(run)]
    for frame in run.frames[:1]:
        binned, same, worst = floats.compare(frame.geometry, frame.words)
        verdict = "PASS" if same >= 0.999 * binned and max(worst.values()) <= 1 else "FAIL"
        lines.append(f"{verdict} accuracy of the simulated records: {same} of {binned} "
                     f"identical, largest differences {worst}")

    # The target figure over 100,000 records of the same source, once
    if build.name != "default":
        return lines
    frame = run.frames[0]
    words = sources.Source(scanners.Scanner(), np.random.default_rng(SEED)).records(100000, delayed=0)
    binned, same, worst = floats.compare(frame.geometry, words)
    share = same / max(binned, 1)
    verdict = "PASS" if share >= 0.999 and max(worst.values()) <= 1 else "FAIL"
    lines.append(f"{verdict} accuracy over 100,000 records: {same} of {binned} identical "
                 f"({100 * share:.3f} %), largest differences {worst}")
    return lines
