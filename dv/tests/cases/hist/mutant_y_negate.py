"""Modules whose POS_Y runs against the scanner axis."""

import scanner as scanners
import targets
import thy_hist_model as model

SEED = 403


def build(test):
    done = test.configure()

    # Turn POS_Y of ring 1 around, with AXIAL at the far edge, so every point stays in place
    scanner = test.layout.scanner
    face = round(scanner.face * scanners.UNIT)
    for index in range(scanner.per_ring, scanner.modules):
        entry = dict(test.modules[index])
        axial = model.signed(entry["MODULE_AXIAL"], 20) + face
        entry["MODULE_AXIAL"] = (axial & 0xFFFFF) | 1 << 31
        done = test.module(done, index, entry)

    # Clear both banks, enable bank 0 and offer records that bin
    test.clear(done)
    cycle = test.enable(test.wait_clean(done), 0) + 2
    end = test.traffic(cycle, test.binned_words(400), gaps=(0, 2))
    test.close_frame(end + 300, 0)
    test.finish()


def measure(run, build, inputs):
    return [targets.closed_frames(run)]
