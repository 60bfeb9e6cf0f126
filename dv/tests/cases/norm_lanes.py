"""Norm lane edges on an idle block."""

import numpy as np
import readout
import thy_model

SEED = 151
NORM_LANES = 16
ENERGY = 4096
GAP = 8


def calibration(tables, channel):
    """Return the calibrated value of every raw charge of ``channel``."""
    raw = np.arange(thy_model.CHARGE_MAX + 1, dtype=np.int64)
    value = (np.maximum(raw - tables.pedestal[channel], 0) * tables.gain[channel] + (1 << 14)) >> 15
    return np.minimum(value, thy_model.CHARGE_MAX)


def shaped(test, frame, channel, value, energy):
    """Return a copy of ``frame`` with ``value`` calibrated in ``channel`` and an energy sum of ``energy``."""
    tables = test.tables
    made = frame.copy()
    reach = [calibration(tables, c) for c in range(test.params.n_ch)]

    # Place the dominant channel
    found = np.flatnonzero(reach[channel] == value)
    if not found.size:
        return None
    made.charges[channel] = found[0]

    # Scale the rest of the light to the remaining energy
    calibrated, _ = thy_model.calibrate(tables, frame.charges)
    calibrated[channel] = 0
    rest = energy - value
    target = np.floor(calibrated * rest / max(int(calibrated.sum()), 1)).astype(np.int64)
    for c in range(test.params.n_ch):
        if c != channel:
            made.charges[c] = int(np.argmin(np.abs(reach[c] - target[c])))

    # Make up the difference on the brightest of the other channels
    for c in np.argsort(-target):
        if c == channel:
            continue
        now = thy_model.calibrate(tables, made.charges)[0]
        wanted = int(now[c]) + energy - int(now.sum())
        found = np.flatnonzero(reach[c] == wanted)
        if 0 <= wanted < value and found.size:
            made.charges[c] = found[0]
            return made
    return None


def junk_padding(beats, n_ch, number):
    """Fill the lanes past N_CH in the last beat with full-scale charges and early hits."""
    tdata, tuser, tlast = beats[-1]
    for lane in range(n_ch - readout.LANES * (len(beats) - 1), readout.LANES):
        stamp = (number * 977 + 13 * lane) & readout.STAMP_MASK
        tdata |= (readout.CHARGE_MASK | stamp << 12) << (32 * lane)
        tuser |= 1 << lane
    beats[-1] = (tdata, tuser, tlast)
    return beats


def build(test):
    params = test.params
    n_ch = params.n_ch
    pitch = test.geometry.sipm_pitch
    test.sink(0, 1)
    test.events = []

    # Put the largest charge on the first and last lane of every group and on the last channel
    edges = []
    for group in range(-(-n_ch // NORM_LANES)):
        edges += [NORM_LANES * group, min(NORM_LANES * group + NORM_LANES - 1, n_ch - 1)]
    edges = sorted(set(edges + [n_ch - 1]))
    for channel in edges:
        row, col = divmod(channel, params.ch_side)
        frame = test.light_frames(1, xyz=((col + 0.5) * pitch, (row + 0.5) * pitch, 6.0),
                                  p_compton=0.0)[0].copy()
        frame.charges[channel] = thy_model.CHARGE_MAX
        test.events.append((f"channel {channel}", channel, frame))

    # Shape n = 255 exactly and clipped at a power-of-two energy. Y1 never reaches its clamp,
    # and a power of two gives its largest value, 2**17 - 2.
    light = test.light_frames(40, xyz=((params.ch_side - 0.5) * pitch,) * 2 + (6.0,), p_compton=0.0)
    last = n_ch - 1
    values = np.arange(1, ENERGY)
    shift, recip = thy_model.reciprocal(ENERGY, params.esum_w)
    scaled = (values << shift) >> (params.esum_w - 12)
    unclipped = (scaled * recip + (1 << 18)) >> 19
    for label, value in (("n 255 exactly", int(values[unclipped == 255].max())),
                         ("n clipped to 255", int(values[unclipped == 262].min()))):
        for frame in light:
            made = shaped(test, frame, last, value, ENERGY)
            if made is not None:
                test.events.append((f"{label}, energy {ENERGY}", last, made))
                break
        else:
            raise RuntimeError(f"no frame shapes to {label}")

    # Send each event once the previous one has left
    cycle = 20
    for number, (label, channel, frame) in enumerate(test.events):
        beats = frame.beats()
        if n_ch % readout.LANES:
            beats = junk_padding(beats, n_ch, number)
        _, result = test.result(frame)
        cycle = test.send(cycle, beats) + params.l1 + GAP
        if result.recentered:
            cycle += params.sched_g + result.repass
    test.end(cycle)


def check(test, run):
    params = test.params
    steps = -(-params.n_ch // NORM_LANES)
    p = 17 + steps
    l1 = p + params.pass_len - 1 + params.sched_g + 3
    records = run.records
    if len(records) != len(test.events) or len(run.frames) != len(test.events):
        raise AssertionError(f"{len(records)} records for {len(test.events)} events")
    for (label, channel, _), event in zip(test.events, records):
        extra = params.sched_g + event.search.repass if event.search.recentered else 0
        if (event.take, event.launch, event.leave) != (event.last + 7, event.last + p,
                                                      event.last + l1 + extra):
            raise AssertionError(f"{label}: take {event.take}, launch {event.launch}, "
                                 f"leave {event.leave} after last beat {event.last}")
        query = event.search.query
        if query[channel] != query.max():
            raise AssertionError(f"{label}: n {query[channel]} is not the largest")
        if label.startswith("n "):
            shift, recip = thy_model.reciprocal(event.energy, params.esum_w)
            if event.energy != ENERGY or recip != (1 << 17) - 2 or query[channel] != 255:
                raise AssertionError(f"{label}: energy {event.energy}, Y1 {recip}, "
                                     f"n {query[channel]}")
    recentered = sum(event.search.recentered for event in records)
    test.note(f"NORM_STEPS {steps}, P {p}, L1 {l1}, {len(records)} idle events "
              f"({recentered} re-centered) on channels "
              f"{', '.join(str(channel) for _, channel, _ in test.events)}")
