"""Junk in the padding lanes of the last beat."""

import numpy as np
import readout

SEED = 131
PARAMS = "c7_g20_w9_d3"
GAP = 400
STAMP_MOD = 1 << 20


def padded(frame, number):
    """Return the beats of ``frame`` with full-scale charge, early stamps and hits in the padding lanes."""
    beats = frame.beats()
    tdata, tuser, tlast = beats[-1]
    first = len(frame.charges) - 4 * (len(beats) - 1)

    # Stamp the padding lanes ahead of the earliest real hit
    hit_stamps = frame.stamps[frame.hits]
    early = int(hit_stamps.min()) if hit_stamps.size else 0
    for lane in range(first, readout.LANES):
        charge = readout.CHARGE_MASK if (number + lane) % 3 else number % readout.CHARGE_MASK
        stamp = (early - 40 - 7 * lane) % STAMP_MOD
        tdata |= (charge | stamp << 12) << (32 * lane)
        tuser |= 1 << lane
    beats[-1] = (tdata, tuser, tlast)
    return beats


def build(test):
    if test.params.n_ch % readout.LANES == 0:
        raise ValueError("the case needs a build with padding lanes, such as 7,20,9,3")

    # Send light frames with junk padding, spaced and then back to back
    test.sink(0, 1)
    cycle = 20
    frames = test.light_frames(48)
    for number, frame in enumerate(frames[:32]):
        test.send(cycle, padded(frame, number))
        cycle += GAP
    for number, frame in enumerate(frames[32:], 32):
        cycle = test.send(cycle, padded(frame, number))
    test.end(cycle + 4000)


def check(test, run):
    if not any(frame.outcome == "output" for frame in run.frames):
        raise AssertionError("no frame reached the output")
    test.note(f"{len(run.records)} records with junk in every padding lane")
