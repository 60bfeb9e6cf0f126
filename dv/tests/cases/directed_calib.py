"""Calibration, saturation, mask, energy window and time corner cases."""

import numpy as np

SEED = 103
SPACING = 260


def build(test):
    params = test.params
    n_ch = params.n_ch
    last = n_ch - 1

    # Mask three channels and build the library for that mask
    masked = [n_ch // 7, n_ch // 2 - 5, 4 * n_ch // 5]
    mask = np.zeros(n_ch, dtype=bool)
    mask[masked] = True
    test.use_mask(mask)
    tables = test.tables

    # Give one channel a gain near 2 so that it overflows before the ADC does
    hot = n_ch // 2 + 3
    tables.gain[hot] = 0xFFFF
    test.configure(kcode=0, e_low=0, e_high=0xFFFFF)
    test.sink(0, 1)
    side = test.geometry.side
    frames = test.light_frames(40, xy_box=(0.25 * side, 0.75 * side, 0.25 * side, 0.75 * side),
                               p_compton=0.0)
    directed = []

    def add(label, frame):
        directed.append((label, frame))

    # Plain events
    add("plain", frames[0])
    add("plain", frames[1])

    # Charges at and below the pedestal
    frame = frames[2].copy()
    for offset, channel in enumerate(range(0, n_ch, 7)):
        frame.charges[channel] = max(0, int(tables.pedestal[channel]) - 3 * offset)
    frame.charges[5] = tables.pedestal[5] + 1
    add("pedestal above charge", frame)

    # Gain overflow on the hot channel, and the last values on each side of it
    trial = np.arange(4095)
    value = (np.maximum(trial - int(tables.pedestal[hot]), 0) * int(tables.gain[hot])
             + (1 << 14)) >> 15
    below = int(trial[value <= 4095][-1])
    above = int(trial[value > 4095][0])
    for number, charge in enumerate((below, above, 3600)):
        frame = frames[3 + number].copy()
        frame.charges[hot] = charge
        add(f"hot channel charge {charge}", frame)

    # Raw saturation at 4095 and just below
    frame = frames[8].copy()
    frame.charges[[1, 2, last]] = 4095
    frame.charges[3] = 4094
    add("raw 4095 on three channels", frame)

    # Masked channels with full charge and the earliest stamp
    frame = frames[9].copy()
    frame.charges[masked] = 4095
    frame.hits[masked] = True
    frame.stamps[masked] = (frame.stamps[~mask].min() - 500) % (1 << 20)
    add("masked channels saturated and early", frame)

    # Every channel saturated
    frame = frames[10].copy()
    frame.charges[:] = 4095
    add("all channels saturated", frame)

    # Zero energy
    frame = frames[11].copy()
    frame.charges[:] = 0
    add("zero energy", frame)

    # Time with zero to many hits, across the stamp wrap
    base = frames[12]
    unmasked = [c for c in range(n_ch) if not mask[c]]
    add("no hit", test.with_hits(base, {}))
    add("hit only on masked channels", test.with_hits(base, {c: 1000 for c in masked}))
    add("one hit", test.with_hits(base, {unmasked[5]: 123456}))
    add("two hits across the wrap", test.with_hits(base, {unmasked[1]: -3, unmasked[9]: 2}))
    add("three hits", test.with_hits(base, {unmasked[0]: 700, unmasked[4]: 705, unmasked[20]: 703}))
    add("four equal stamps", test.with_hits(base, {c: 99 for c in unmasked[:4]}))
    wrap = {c: (-40 + 9 * i) for i, c in enumerate(unmasked[10:22])}
    add("twelve hits across the wrap", test.with_hits(base, wrap))
    skewed = {c: 400000 + int(test.tables.skew[c]) * -1 for c in unmasked[30:36]}
    add("stamps that undo the skew", test.with_hits(base, skewed))

    cycle = 20
    for label, frame in directed:
        test.send(cycle, frame)
        cycle += SPACING

    # Narrow the energy window and probe both edges
    reference = test.energy(frames[20])
    low, high = reference - 40, reference + 40
    cycle = test.apply(cycle, kcode=0, e_low=low, e_high=high) + 10
    for target in (low - 1, low, high, high + 1):
        test.send(cycle, test.tune_energy(frames[20], target))
        cycle += SPACING
    cycle = test.apply(cycle, kcode=0, e_low=0, e_high=0xFFFFF) + 10

    # Mask every channel through the load port
    cycle = test.apb_write(cycle + 300, "CTRL", 0x5)
    ready = test.predict().load_ready_rise(cycle)
    words = [tables.read_word(0x600000 + 8 * c) | (1 << 32) for c in range(n_ch)]
    test.axi_write(ready + 4, 0x600000, words)
    cycle = test.apb_write(ready + 4 + 16 * n_ch + 100, "CTRL", 0x1) + 4
    for frame in frames[30:33]:
        test.send(cycle, frame)
        cycle += SPACING
    test.end(cycle + 300)
    test.note(f"directed events: {', '.join(label for label, _ in directed)}")
