"""Energy rejects next to good events at line rate."""

SEED = 153
NORM_LANES = 16
STAMP_SHIFT = 300000


def build(test):
    params = test.params
    peak = test.photopeak()
    e_low, e_high = peak * 45 // 100, peak * 13 // 10
    test.configure(kcode=2, e_low=e_low, e_high=e_high)
    test.sink(0, 1)
    side = test.geometry.side
    frames = iter(test.light_frames(300, p_compton=0.0,
                                    xy_box=(0.3 * side, 0.7 * side, 0.3 * side, 0.7 * side)))

    def good():
        for frame in frames:
            if e_low <= test.energy(frame) <= e_high and not test.result(frame)[1].recentered:
                return frame
        raise RuntimeError("out of single-pass frames inside the energy window")

    # Give every reject hits far from the good events' stamps, so a wrong pairing shows in time
    def reject(kind):
        frame = next(frames).copy()
        if kind == "zero":
            frame.charges[:] = 0
        elif kind == "below":
            frame.charges = frame.charges // 4
        else:
            frame.charges[:] = 4095
        frame.hits[:] = True
        frame.stamps = (frame.stamps + STAMP_SHIFT) % (1 << 20)
        energy = test.energy(frame)
        if e_low <= energy <= e_high and energy:
            raise AssertionError(f"{kind} reject has energy {energy} inside the window")
        return frame

    # Send good, reject, good and reject, good, each group on an idle block
    test.groups = []
    cycle = 20
    for kind in ("zero", "below", "above"):
        for order in ("GRG", "RG"):
            group = [good() if letter == "G" else reject(kind) for letter in order]
            beats = []
            for frame in group:
                beats += frame.beats()
            test.groups.append((f"{order} {kind}", cycle))
            cycle = test.send(cycle, beats) + 2 * params.l1 + params.ii
    test.end(cycle)


def check(test, run):
    params = test.params
    p = 17 + -(-params.n_ch // NORM_LANES)
    by_first = {frame.first: frame for frame in run.frames}
    coincide = 0
    for label, start in test.groups:
        order = label.split()[0]
        group = [by_first[start + number * params.beats] for number in range(len(order))]
        outcomes = ["G" if frame.outcome == "output" else "R" if frame.outcome == "energy reject"
                    else "?" for frame in group]
        if "".join(outcomes) != order:
            raise AssertionError(f"{label}: outcomes {[frame.outcome for frame in group]}")
        good = [frame for frame in group if frame.outcome == "output"]
        first = good[0]
        if (first.take, first.launch, first.leave) != (first.last + 7, first.last + p,
                                                      first.last + params.l1):
            raise AssertionError(f"{label}: first good event at take {first.take}, "
                                 f"launch {first.launch}, leave {first.leave}")
        if len(good) == 2:
            second = good[1]
            free = first.launch + 5
            take = max(second.last + 7, free)
            leave = max(second.last + params.l1, first.leave + params.ii)
            if (second.take, second.leave) != (take, leave):
                raise AssertionError(f"{label}: second good event at take {second.take}, "
                                     f"leave {second.leave}, the timing rules give {take}, {leave}")
            coincide += second.last + 7 == free

    # Require the meeting where P + 5 equals two frames plus the head delay, as at the small build
    if p + 5 == 2 * params.beats + 7 and coincide != 3:
        raise AssertionError(f"only {coincide} of 3 second good events meet norm becoming free")
    test.note(f"{len(test.groups)} groups, {coincide} second good events taken as norm becomes free")
