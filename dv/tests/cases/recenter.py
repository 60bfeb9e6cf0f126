"""Window rims, grid corners and exact distance ties."""

import thy_model

SEED = 109
SPACING = 500
SHIFTS = [(1, 0), (-1, 0), (0, 1), (0, -1), (1, 1), (-1, 1), (1, -1), (-1, -1)]


def visited(params, result):
    indices = set(thy_model.pass_indices(params, result.origin))
    if result.recentered:
        indices |= set(thy_model.pass_indices(params, result.second_origin))
    return indices


def build(test):
    params = test.params
    tables = test.tables
    half = params.half
    side = test.geometry.side
    pitch = test.geometry.grid_pitch

    # Take central single-site events with one event per cell and a clean first pass
    clean = []
    cells = set()
    for frame in test.light_frames(400, p_compton=0.0,
                                   xy_box=(0.3 * side, 0.7 * side, 0.3 * side, 0.7 * side)):
        _, result = test.result(frame)
        if result.cell not in cells and not result.rim:
            cells.add(result.cell)
            clean.append((frame, result))

    # Move each event's correction entry so that its own point lies on the rim
    directed = []
    spare = iter(clean)
    for dx, dy in SHIFTS * 2:
        for frame, result in spare:
            index = result.cell[1] * 64 + result.cell[0]
            original = int(tables.correction[index])
            gx = min(max(result.point[0] + dx * half, 0), params.grid - 1)
            gy = min(max(result.point[1] + dy * half, 0), params.grid - 1)
            tables.correction[index] = (gy << 8) | gx
            if test.result(frame)[1].recentered:
                directed.append((f"shift {dx * half},{dy * half}", frame))
                break
            tables.correction[index] = original

    # Corner events keep their clamped window
    last = params.grid - 1
    for corner_x, corner_y in ((0, 0), (last, 0), (0, last), (last, last)):
        corner = (min(corner_x, params.grid - params.win), min(corner_y, params.grid - params.win))
        for attempt in range(90):
            fraction = 0.2 + 0.3 * (attempt % 3)
            x = (corner_x + (fraction if corner_x == 0 else 1 - fraction)) * pitch
            y = (corner_y + (fraction if corner_y == 0 else 1 - fraction)) * pitch
            depth = (4.0, 8.0, 14.0, 11.0, 6.0)[attempt // 3 % 5]
            frame = test.light_frames(1, xyz=(x, y, depth), p_compton=0.0)[0]
            _, result = test.result(frame)
            if result.rim and not result.recentered and result.origin == corner:
                directed.append((f"corner {corner_x},{corner_y}", frame))
                break

            # Point the cell at the corner itself when the natural entry misses it
            index = result.cell[1] * 64 + result.cell[0]
            original = int(tables.correction[index])
            tables.correction[index] = (corner_y << 8) | corner_x
            _, result = test.result(frame)
            if result.rim and not result.recentered and result.origin == corner:
                directed.append((f"corner {corner_x},{corner_y}", frame))
                break
            tables.correction[index] = original
        else:
            raise RuntimeError(f"no corner event at {corner_x},{corner_y}")

    # Copy the nearest pattern into a twin, keeping every directed event intact
    def make_tie(label, frame, candidates, nearest):
        for twin in sorted(set(candidates) - {nearest}, key=lambda i: abs(i - nearest)):
            saved = tables.library[twin].copy()
            tables.library[twin] = tables.library[nearest]
            trial = directed + [(f"{label} {nearest}={twin}", frame)]
            if all(holds(name, test.result(other)[1]) for name, other in trial):
                directed.append(trial[-1])
                return True
            tables.library[twin] = saved
        return False

    # Tie across the passes, the lower index visited first and visited second
    for want_lower in (True, False):
        for label, frame in list(directed):
            _, result = test.result(frame)
            if not label.startswith("shift") or result.nearest != result.first_nearest:
                continue
            second = visited(params, result) - set(thy_model.pass_indices(params, result.origin))
            pool = [i for i in second if (i < result.nearest) == want_lower]
            if pool and make_tie("tie across passes", frame, pool, result.nearest):
                break

    # Tie in one pass, with the twin below and above the nearest
    for want_lower in (True, False):
        for frame, result in spare:
            window = set(thy_model.pass_indices(params, result.origin))
            pool = [i for i in window if (i < result.nearest) == want_lower]
            if make_tie("tie in one pass", frame, pool, result.nearest):
                break

    test.directed = directed
    test.sink(0, 1)
    cycle = 20
    for kcode in (0, 4):
        if kcode:
            cycle = test.apply(cycle, kcode=kcode) + 10
        for label, frame in directed:
            test.send(cycle, frame)
            cycle += SPACING
    test.end(cycle + 200)


def holds(label, result):
    """Return True when a directed event still does what its label says."""
    if label.startswith("shift"):
        return result.recentered
    if label.startswith("corner"):
        return result.rim and not result.recentered
    first, second = (int(part) for part in label.split()[-1].split("="))
    distances = dict(result.entries)
    return (first in distances and distances.get(first) == distances.get(second)
            and result.nearest == min(first, second)
            and result.recentered == label.startswith("tie across"))


def check(test, run):
    labels = [label for label, _ in test.directed]
    for label, event in zip(labels * 2, run.records):
        if not holds(label, event.search):
            raise AssertionError(f"{label} does not hold at k code {event.config[1]}")
    counts = [sum(label.startswith(kind) for label in labels)
              for kind in ("shift", "corner", "tie across", "tie in one")]
    if counts[0] < 12 or counts[1] != 4 or counts[2] != 2 or counts[3] != 2:
        raise AssertionError(f"directed events missing: {counts}")
    test.note(f"directed: {', '.join(labels)}")
