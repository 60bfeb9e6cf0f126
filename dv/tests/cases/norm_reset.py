"""One-cycle resets during the norm group steps."""

SEED = 154
NORM_LANES = 16
GAP = 8


def build(test):
    params = test.params
    steps = -(-params.n_ch // NORM_LANES)
    side = test.geometry.side
    test.sink(0, 1)

    # Cut events on one side of the block and follow them with events on the other
    def frames(low, high):
        for frame in test.light_frames(60, p_compton=0.0,
                                       xy_box=(low * side, high * side, low * side, high * side)):
            if not test.result(frame)[1].recentered:
                yield frame
    cut = frames(0.15, 0.4)
    after = frames(0.6, 0.85)

    # Reset in each cycle from h + 5 to h + 6 + NORM_STEPS, then enable and send at once
    test.segments = []
    cycle = 20
    for offset in range(5, 7 + steps):
        head = test.send(cycle, next(cut)) - 1 + 7
        test.reset(head + offset, 1)
        access = test.apply(head + offset + 1, enable=1)
        if access != head + offset + 2:
            raise AssertionError("APPLY after the reset not taken in the second cycle")
        test.segments.append((offset, cycle, access + 2))
        cycle = test.send(access + 2, next(after)) + params.l1 + GAP
    test.end(cycle)


def check(test, run):
    params = test.params
    by_first = {frame.first: frame for frame in run.frames}
    for offset, first, following in test.segments:
        cut = by_first[first]
        if cut.take != cut.last + 7 or cut.outcome != "lost in reset" or cut.launch is not None:
            raise AssertionError(f"h + {offset}: cut event taken in {cut.take}, "
                                 f"{cut.outcome}, launch {cut.launch}")
        frame = by_first.get(following)
        if frame is None or frame.outcome != "output" or frame.leave != frame.last + params.l1:
            raise AssertionError(f"h + {offset}: no record at L1 from the frame in cycle {following}")
    if len(run.records) != len(test.segments):
        raise AssertionError(f"{len(run.records)} records for {len(test.segments)} segments")
    test.note(f"resets at h + {test.segments[0][0]} to h + {test.segments[-1][0]}, "
              f"each followed by a record at L1")
