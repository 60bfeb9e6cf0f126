"""Frame errors, orphans and dropped frames, each followed at once by a good frame."""

import readout

SEED = 104
GAP = 400


def build(test):
    side = test.geometry.side
    frames = iter(test.light_frames(40, xy_box=(0.2 * side, 0.8 * side, 0.2 * side, 0.8 * side),
                                    p_compton=0.0))
    test.sink(0, 1)
    cycle = 20

    def pair(bad):
        nonlocal cycle
        beats = list(bad) + next(frames).beats()
        start = cycle
        test.send(cycle, beats)
        cycle += len(beats) + GAP
        return start

    def beats():
        return next(frames).beats()

    # Error kinds
    pair([])
    pair(readout.truncated(beats(), 5))
    pair(readout.truncated(beats(), 1))
    test.send(cycle, readout.cut_by_next(beats(), 7, beats()))
    cycle += 7 + test.params.beats + GAP
    pair(readout.without_tlast(beats()))
    pair(readout.with_wrong_channel(beats(), 5))
    pair(readout.with_wrong_channel(beats(), test.params.beats - 1))
    repeated = beats()
    pair(repeated[:4] + [repeated[3]] + repeated[4:])

    # Length error followed by a stray beat with tlast
    long_frame = readout.without_tlast(beats())
    extra = (0, (4 * test.params.beats) << 4, 1)
    pair(long_frame + [extra])

    # Orphan runs, one without and one with tlast
    pair(beats()[3:7])
    orphans = beats()
    pair(orphans[-4:] + orphans[4:6])

    # Dropped frames while disabled, enabled again for the next first beat
    count = test.params.beats
    for bad in (readout.without_tlast(beats()), readout.truncated(beats(), count // 2)):
        test.apply(cycle - 10, enable=0)
        access = test.apply(cycle + len(bad) - 3, enable=1)
        if access + 2 != cycle + len(bad):
            raise AssertionError("APPLY access not where the case needs it")
        pair(bad)

    # Dropped frame without tlast in load mode, gate down for the next first beat
    test.apb_write(cycle - 10, "CTRL", 0x5)
    access = test.apb_write(cycle + count - 2, "CTRL", 0x1)
    if access + 1 != cycle + count:
        raise AssertionError("LOAD_REQ clear not where the case needs it")
    pair(readout.without_tlast(beats()))
    test.end(cycle + 200)


EXPECTED = {"CNT_ERR_TRUNC": 3, "CNT_ERR_LENGTH": 2, "CNT_ERR_ORDER": 6, "CNT_DROP_DISABLED": 2,
            "CNT_DROP_LOAD": 1, "CNT_OUTPUT": 14, "CNT_ENERGY_REJECT": 0, "CNT_DROP_FULL": 0}


def check(test, run):
    for name, value in EXPECTED.items():
        if run.counters[name] != value:
            raise AssertionError(f"{name} is {run.counters[name]}, the case intends {value}")
