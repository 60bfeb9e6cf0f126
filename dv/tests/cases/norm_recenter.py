"""Longest re-centered pass, then an event at line rate."""

SEED = 155
PAIRS = 2
NORM_LANES = 16
SHIFTS = [(1, 1), (-1, -1), (1, -1), (-1, 1)]


def build(test):
    params = test.params
    tables = test.tables
    half = params.half
    side = test.geometry.side
    longest = (params.win ** 2 - (params.win - half) ** 2) * params.doi_bins
    centre = test.light_frames(300, p_compton=0.0,
                               xy_box=(0.35 * side, 0.65 * side, 0.35 * side, 0.65 * side))

    # Point a cell's correction entry half a window away until the pass is re-centered by the longest M
    firsts = []
    cells = set()
    for frame in centre:
        _, result = test.result(frame)
        if result.recentered or result.cell in cells:
            continue
        index = result.cell[1] * 64 + result.cell[0]
        original = int(tables.correction[index])
        for dx, dy in SHIFTS:
            for nudge in range(-1, 2):
                gx = result.point[0] + dx * (half + nudge)
                gy = result.point[1] + dy * (half + nudge)
                if not (0 <= gx < params.grid and 0 <= gy < params.grid):
                    continue
                tables.correction[index] = (gy << 8) | gx
                if test.result(frame)[1].repass == longest:
                    break
            else:
                continue
            break
        else:
            tables.correction[index] = original
            continue
        cells.add(result.cell)
        firsts.append(frame)
        if len(firsts) == PAIRS:
            break
    if len(firsts) < PAIRS:
        raise RuntimeError(f"only {len(firsts)} events re-center by M = {longest}")

    # Follow each with a single-pass event from a far corner of the block
    corners = [(0.05, 0.25), (0.75, 0.95)]
    seconds = []
    for number in range(PAIRS):
        low, high = corners[number % 2]
        for frame in test.light_frames(60, p_compton=0.0,
                                       xy_box=(low * side, high * side, low * side, high * side)):
            _, result = test.result(frame)
            if not result.recentered and result.cell not in cells:
                seconds.append(frame)
                break
        else:
            raise RuntimeError("no single-pass event in the far corner")

    test.sink(0, 1)
    test.longest = longest
    test.pairs = []
    cycle = 20
    for first, second in zip(firsts, seconds):
        test.pairs.append(cycle)
        cycle = test.send(cycle, first)
        cycle = test.send(cycle, second) + 2 * params.l1 + longest + params.sched_g
    test.end(cycle)


def check(test, run):
    params = test.params
    p = 17 + -(-params.n_ch // NORM_LANES)
    by_first = {frame.first: frame for frame in run.frames}
    for start in test.pairs:
        first = by_first[start]
        second = by_first[start + params.beats]
        if not first.search.recentered or first.search.repass != test.longest:
            raise AssertionError(f"event at {start} re-centers by M = {first.search.repass}")
        if (first.take, first.launch) != (first.last + 7, first.last + p):
            raise AssertionError(f"event at {start} taken in {first.take} and launched in "
                                 f"{first.launch} after its last beat in {first.last}")
        if second.search.recentered or second.launch != first.final + 1 \
                or second.leave != first.leave + params.ii:
            raise AssertionError(f"event at {start + params.beats}: launch {second.launch} after "
                                 f"x2 = {first.final}, leave {second.leave} after {first.leave}")
    test.note(f"{len(test.pairs)} pairs with M = {test.longest}, first events launched at "
              f"t_last + {p}")
