"""Exact distance ties from duplicate library patterns, at k 1 and 16."""

import thy_model

SEED = 126
SHIFTS = [(-1, 0), (0, -1), (1, 0), (0, 1), (-1, -1), (1, 1)]
MANY = 20


def twin_offset(tables, source, target):
    """Give the twin its own time offset, so that the record's time shows which one won."""
    tables.offsets[target] = thy_model.sign16(int(tables.offsets[source]) + 1000)


def tie(first, second, recentered):
    def holds(result):
        distances = dict(result.entries)
        return (first in distances and second in distances
                and distances[first] == distances[second]
                and result.nearest == min(first, second) and result.recentered == recentered)
    return holds


def many(indices):
    kept = sorted(indices)[:thy_model.KEEP]

    def holds(result):
        return ([index for index, _ in result.entries] == kept
                and len({distance for _, distance in result.entries}) == 1
                and not result.recentered)
    return holds


def boundary(last, twin, distance):
    winner, loser = min(last, twin), max(last, twin)

    def holds(result):
        indices = [index for index, _ in result.entries]
        return result.entries[-1] == (winner, distance) and loser not in indices
    return holds


def build(test):
    params = test.params
    tables = test.tables
    half = params.half
    side = test.geometry.side

    # Take central single-site events, one per cell
    pool = []
    cells = set()
    for frame in test.light_frames(600, p_compton=0.0,
                                   xy_box=(0.3 * side, 0.7 * side, 0.3 * side, 0.7 * side)):
        _, result = test.result(frame)
        if result.cell not in cells and not result.rim:
            cells.add(result.cell)
            pool.append(frame)
    pool = iter(pool)
    directed = []

    def search(frame):
        return test.result(frame)[1]

    def intact(extra):
        return all(holds(search(frame)) for _, frame, holds in directed + [extra])

    def copy_into(source, targets):
        saved = [(target, tables.library[target].copy(), int(tables.offsets[target]))
                 for target in targets]
        for target in targets:
            tables.library[target] = tables.library[source]
            twin_offset(tables, source, target)
        return saved

    def restore(saved):
        for target, pattern, offset in saved:
            tables.library[target] = pattern
            tables.offsets[target] = offset

    def add_tie(label, frame, candidates, recentered):
        nearest = search(frame).nearest
        for twin in sorted(candidates, key=lambda index: abs(index - nearest)):
            saved = copy_into(nearest, [twin])
            item = (f"{label} {min(nearest, twin)}={max(nearest, twin)}", frame,
                    tie(nearest, twin, recentered))
            if intact(item):
                directed.append(item)
                return True
            restore(saved)
        return False

    def rim(origin, index):
        gx, gy, _ = params.coordinates(index)
        last = params.win - 1
        return gx in (origin[0], origin[0] + last) or gy in (origin[1], origin[1] + last)

    # Ties in one pass, twin below and above the nearest
    for lower in (True, False):
        for frame in pool:
            result = search(frame)
            window = thy_model.pass_indices(params, result.origin)
            candidates = [index for index in window if (index < result.nearest) == lower
                          and index != result.nearest and not rim(result.origin, index)]
            if add_tie("one pass", frame, candidates, False):
                break

    # Ties across the passes, the twin only in the re-centered window
    for lower in (True, False):
        done = False
        for dx, dy in SHIFTS:
            for frame in pool:
                result = search(frame)
                index = result.cell[1] * 64 + result.cell[0]
                original = int(tables.correction[index])
                gx = min(max(result.point[0] + dx * half, 0), params.grid - 1)
                gy = min(max(result.point[1] + dy * half, 0), params.grid - 1)
                tables.correction[index] = (gy << 8) | gx
                moved = search(frame)
                if moved.recentered and moved.nearest == moved.first_nearest:
                    second = (set(thy_model.pass_indices(params, moved.second_origin))
                              - set(thy_model.pass_indices(params, moved.origin)))
                    candidates = [i for i in second if (i < moved.nearest) == lower]
                    if add_tie("across passes", frame, candidates, True):
                        done = True
                        break
                tables.correction[index] = original
                break
            if done:
                break

    # Many-way tie, so that the 16 kept entries are the lowest indices of the tie
    for frame in pool:
        result = search(frame)
        window = thy_model.pass_indices(params, result.origin)
        inner = [index for index in window
                 if index != result.nearest and not rim(result.origin, index)]
        inner.sort(key=lambda index: abs(index - result.nearest))
        twins = inner[:MANY]
        if len(twins) < MANY:
            continue
        saved = copy_into(result.nearest, twins)
        item = (f"many-way tie of {MANY + 1}", frame, many(twins + [result.nearest]))
        if intact(item):
            directed.append(item)
            break
        restore(saved)

    # Tie on the sixteenth entry, the twin below and above it
    for lower in (True, False):
        for frame in pool:
            result = search(frame)
            last, distance = result.entries[-1]
            kept = {index for index, _ in result.entries}
            window = thy_model.pass_indices(params, result.origin)
            candidates = [index for index in window
                          if index not in kept and (index < last) == lower]
            found = False
            for twin in sorted(candidates, key=lambda index: abs(index - last)):
                saved = copy_into(last, [twin])
                item = (f"sixteenth entry {min(last, twin)}={max(last, twin)}", frame,
                        boundary(last, twin, distance))
                if intact(item):
                    directed.append(item)
                    found = True
                    break
                restore(saved)
            if found:
                break

    # Send every event at k 1, then at k 16
    test.directed = directed
    test.sink(0, 1)
    spacing = params.l1 + params.sched_g + params.pass_len + 100
    cycle = 20
    test.sent = {}
    for kcode in (0, 4):
        if kcode:
            cycle = test.apply(cycle, kcode=kcode) + 10
        for label, frame, _ in directed:
            test.sent[cycle] = label
            test.send(cycle, frame)
            cycle += spacing
    test.end(cycle + 200)


def check(test, run):
    rules = {label: holds for label, _, holds in test.directed}
    kinds = ["one pass", "across passes", "many-way", "sixteenth"]
    counts = [sum(label.startswith(kind) for label in rules) for kind in kinds]
    if counts != [2, 2, 1, 2]:
        raise AssertionError(f"directed ties missing: {dict(zip(kinds, counts))}")
    seen = 0
    for event in run.records:
        label = test.sent[event.first]
        if not rules[label](event.search):
            raise AssertionError(f"{label} does not hold at k code {event.config[1]}")
        seen += 1
    if seen != 2 * len(rules):
        raise AssertionError(f"{seen} records for {len(rules)} events at two k codes")
    test.note(f"directed: {', '.join(rules)}")
