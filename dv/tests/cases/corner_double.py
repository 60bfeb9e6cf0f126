"""One beat that ends two frames, with snapshots around it."""

import thy_model

SEED = 122
GAP = 300
COUNTERS = thy_model.COUNTER_NAMES


def snapshot(test, access, control=0x9):
    """Write SNAPSHOT with its access in ``access`` and read every counter back."""
    if test.apb_write(access - 1, "CTRL", control) != access:
        raise AssertionError(f"snapshot access not in cycle {access}")
    for name in COUNTERS:
        test.apb_read(access + 1, name)


def build(test):
    side = test.geometry.side
    frames = iter(test.light_frames(40, p_compton=0.0,
                                    xy_box=(0.2 * side, 0.8 * side, 0.2 * side, 0.8 * side)))
    test.sink(0, 1)
    test.probes = []
    cycle = 20

    # Cut an open frame with a first beat that carries tlast
    for offset in (0, 1):
        cycle = test.send(cycle, next(frames)) + GAP
        test.send(cycle, next(frames).beats()[:5])
        cut = cycle + 5
        tdata, tuser, _ = next(frames).beats()[0]
        test.send(cut, [(tdata, tuser, 1)])
        snapshot(test, cut + offset)
        test.probes.append(("two truncations", cut, cut + offset))
        cycle = test.apb_done + 20

    # Raise the load gate in the cycle of a first beat, with an open frame
    for control, delay in ((0xD, 0), (0x5, 2)):
        cycle = test.send(cycle, next(frames)) + GAP
        test.send(cycle, next(frames).beats()[:5])
        access = test.apb_write(cycle + 3, "CTRL", control)
        rise = access + 1
        if rise != cycle + 5:
            raise AssertionError("LOAD_REQ access not where the case needs it")
        test.send(rise, next(frames))
        if delay:
            snapshot(test, access + delay, 0xD)
        else:
            for name in COUNTERS:
                test.apb_read(access + 1, name)
        test.probes.append(("two load drops", rise, access + delay))
        cycle = test.apb_write(test.apb_done + 10, "CTRL", 0x1) + 20

    cycle = test.send(cycle, next(frames))
    test.end(cycle + 400)


def check(test, run):
    by_first = {frame.first: frame for frame in run.frames}
    for label, cycle, access in test.probes:
        beat = by_first[cycle]
        before = by_first[max(first for first in by_first if first < cycle)]
        if label == "two truncations":
            wanted = ("truncation (channel 0)", "truncation (tlast)")
        else:
            wanted = ("dropped load (abort)", "dropped load")
        if (before.outcome, beat.outcome) != wanted:
            raise AssertionError(f"{label} at {cycle}: outcomes {before.outcome}, {beat.outcome}")
    test.note("probes: " + ", ".join(f"{label} at {cycle}, snapshot at {access}"
                                     for label, cycle, access in test.probes))
