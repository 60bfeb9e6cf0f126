"""Positioning accuracy at every k."""

import numpy as np

SEED = 141
LONG = True
EVENTS = 20000
KCODES = (0, 1, 2, 3, 4)
MARGIN = 4


def window_frames(test, count, e_low, e_high):
    frames = []
    while len(frames) < count:
        batch = test.light_frames(count)
        energy = np.array([test.energy(frame) for frame in batch])
        frames += [frame for frame, value in zip(batch, energy) if e_low <= value <= e_high]
    return frames[:count]


def build(test):
    params = test.params
    peak = test.photopeak()
    e_low, e_high = peak * 45 // 100, peak * 13 // 10
    test.configure(kcode=KCODES[0], e_low=e_low, e_high=e_high)
    test.sink(0, 1)

    # Draw light-model events inside the energy window
    frames = window_frames(test, EVENTS, e_low, e_high)
    test.note(f"energy window {e_low} to {e_high} (photopeak {peak})")

    # Keep the truth of the frames in sending order
    test.sent_charges = np.array([frame.charges for frame in frames])
    test.save_array("site", np.array([frame.site for frame in frames], dtype=np.float64))
    test.save_array("compton", np.array([frame.compton for frame in frames], dtype=bool))
    compton = sum(frame.compton for frame in frames)
    test.note(f"{compton} Compton events ({100 * compton / EVENTS:.1f}%)")

    # Space each event by its own search time, so that the queue stays short
    size = EVENTS // len(KCODES)
    cycle = 20
    for number, frame in enumerate(frames):
        block, position = divmod(number, size)
        if block and position == 0:
            access = test.apply(cycle, kcode=KCODES[block])
            cycle = max(cycle, access + 2)
        _, result = test.result(frame, kcode=KCODES[block])
        test.send(cycle, frame)
        cycle += params.ii + MARGIN
        if result.recentered:
            cycle += params.sched_g + result.repass
        if number % 5000 == 4999:
            print(f"  placed {number + 1} events, cycle {cycle}", flush=True)
    test.end(cycle + params.l1 + 400)


def check(test, run):
    size = EVENTS // len(KCODES)
    if len(run.records) != EVENTS:
        raise AssertionError(f"{len(run.records)} records for {EVENTS} events")
    kcodes = np.array([event.config[1] for event in run.records])
    if not np.array_equal(kcodes, np.repeat(KCODES, size)):
        raise AssertionError("a record has the k code of the wrong block")
    if not np.array_equal([event.charges for event in run.records], test.sent_charges):
        raise AssertionError("records are not in the order of the frames sent")
    levels = max(entry[0] for entry in run.timeline)
    recentered = sum(event.search.recentered for event in run.records)
    test.note(f"queue level at most {levels}, {recentered} re-centered "
              f"({100 * recentered / EVENTS:.1f}%)")

    # Keep what the accuracy measurement needs
    params = test.params
    test.save_array("params", [params.ch_side, params.grid, params.win, params.doi_bins])
    test.save_array("library", run.tables.library.astype(np.uint8))
    test.save_array("mask", run.tables.mask)
    test.save_array("calibrated", np.array([event.calibrated for event in run.records],
                                           dtype=np.int32))
    test.save_array("kcode", kcodes.astype(np.int8))
