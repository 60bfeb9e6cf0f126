#!/usr/bin/env python3
# K-nearest selector reference model

import argparse
import random
import sys
from collections import Counter, namedtuple
from pathlib import Path

K_MAX = 16
KCODE_COUNT = 8
POS_SCALE = 26214
LAT_REF = 4
LAT_DECIDE = 2
LAT_RESULT = 2
RESET_CYCLES = 4

BUILDS = {
    "default": (8, 32, 7, 4),
    "large": (12, 48, 9, 4),
    "small": (6, 16, 5, 1),
    "odd": (7, 20, 9, 3),
}

Candidate = namedtuple(
    "Candidate",
    "index gx gy doi origin_x origin_y first_event first_pass last_pass pass_number kcode distance",
)
Decision = namedtuple("Decision", "recenter origin_x origin_y nearest alt_x alt_y")


def clog2(value):
    return (value - 1).bit_length() if value > 1 else 0


class Params:
    def __init__(self, ch_side, grid, win, doi_bins):
        self.ch_side = ch_side
        self.grid = grid
        self.win = win
        self.doi_bins = doi_bins
        self.dist_w = 17 + clog2(ch_side * ch_side)
        self.tree = (clog2(ch_side * ch_side) + 1) // 2
        self.idx_w = max(1, clog2(grid * grid * doi_bins))
        self.half = win // 2
        self.pass_len = win * win * doi_bins
        self.dist_max = (1 << self.dist_w) - 1
        self.origin_max = grid - win

        # Cycles from the cycle after a final decision to the next first candidate
        self.restart = LAT_REF + 1 + self.tree

    def index(self, gx, gy, doi):
        return (gy * self.grid + gx) * self.doi_bins + doi

    def clamp_origin(self, g):
        return min(max(g - self.half, 0), self.origin_max)

    def window(self, origin_x, origin_y):
        return [
            (gx, gy, doi)
            for gy in range(origin_y, origin_y + self.win)
            for gx in range(origin_x, origin_x + self.win)
            for doi in range(self.doi_bins)
        ]

    def on_rim(self, gx, gy, origin_x, origin_y):
        last = self.win - 1
        return gx in (origin_x, origin_x + last) or gy in (origin_y, origin_y + last)

    def describe(self):
        return (
            f"CH_SIDE={self.ch_side} GRID={self.grid} WIN={self.win} DOI_BINS={self.doi_bins} "
            f"PASS_LEN={self.pass_len} DIST_W={self.dist_w} IDX_W={self.idx_w} TREE={self.tree}"
        )


# Selector, decision and result

def order_key(candidate):
    return (candidate.distance, candidate.index)


def select(candidates):
    return sorted(candidates, key=order_key)[:K_MAX]


def decide(params, candidates, origin_x, origin_y, pass_number):
    nearest = min(candidates, key=order_key)
    new_x = params.clamp_origin(nearest.gx)
    new_y = params.clamp_origin(nearest.gy)
    moved = (new_x, new_y) != (origin_x, origin_y)
    recenter = pass_number == 0 and moved and params.on_rim(nearest.gx, nearest.gy, origin_x, origin_y)
    if recenter:
        return Decision(1, new_x, new_y, nearest.index, new_x, new_y)
    return Decision(0, origin_x, origin_y, nearest.index, new_x, new_y)


def summarize(candidates, kcode, recentered):
    kept = select(candidates)
    log_k = min(kcode, 4)
    k = 1 << log_k
    counted = kept[:k]
    sum_x = sum(c.gx for c in counted)
    sum_y = sum(c.gy for c in counted)
    sum_doi = sum(c.doi for c in counted)
    return {
        "pos_x": ((2 * sum_x + k) * POS_SCALE + (1 << (log_k + 6))) >> (log_k + 7),
        "pos_y": ((2 * sum_y + k) * POS_SCALE + (1 << (log_k + 6))) >> (log_k + 7),
        "doi": (sum_doi * 16 + (k >> 1)) >> log_k,
        "quality": kept[0].distance,
        "nearest": kept[0].index,
        "recentered": int(recentered),
        "kcode": kcode,
        "k": k,
        "entries": [(c.distance, c.index) for c in kept],
    }


# Cycle schedule of a stream of events

class Stream:
    def __init__(self, params, seed):
        self.params = params
        self.rng = random.Random(seed)
        self.stim = {}
        self.decisions = []
        self.results = []
        self.events = 0
        self.stats = Counter()
        self.cycle = 0
        self.hold_reset(0, RESET_CYCLES)

    def hold_reset(self, start, length):
        for cycle in range(start, start + length):
            previous = self.stim.get(cycle)
            self.stim[cycle] = (0, previous[1] if previous else None)
        self.cycle = max(self.cycle, start + length)
        self.stats["resets"] += 1

    def make_pass(self, points, pass_number, origin, kcode, distance):
        candidates = []
        for ordinal, (gx, gy, doi) in enumerate(points):
            index = self.params.index(gx, gy, doi)
            value = distance(pass_number, ordinal, gx, gy, doi)
            if not 0 <= value <= self.params.dist_max:
                raise ValueError(f"distance {value} out of range")
            candidates.append(
                Candidate(
                    index,
                    gx,
                    gy,
                    doi,
                    origin[0],
                    origin[1],
                    int(pass_number == 0 and ordinal == 0),
                    int(ordinal == 0),
                    int(ordinal == len(points) - 1),
                    pass_number,
                    kcode,
                    value,
                )
            )
        return candidates

    def add_event(self, origin, kcode, distance, gap=0, reset=None):
        params = self.params
        event = self.events
        self.events += 1
        start = self.cycle + gap
        drive = []
        outputs = []

        # First pass
        first = self.make_pass(params.window(*origin), 0, origin, kcode, distance)
        drive += [(start + i, c) for i, c in enumerate(first)]
        first_end = start + len(first) - 1
        first_decision_cycle = first_end + LAT_DECIDE
        decision = decide(params, first, origin[0], origin[1], 0)
        outputs.append(("D", first_decision_cycle, decision))
        union = list(first)
        final = first_decision_cycle
        second_start = None

        # Re-centered pass
        if decision.recenter:
            new_origin = (decision.origin_x, decision.origin_y)
            covered = {(gx, gy) for gx, gy, _ in params.window(*origin)}
            points = [p for p in params.window(*new_origin) if (p[0], p[1]) not in covered]
            overlap_x = max(0, params.win - abs(new_origin[0] - origin[0]))
            overlap_y = max(0, params.win - abs(new_origin[1] - origin[1]))
            if len(points) != (params.win * params.win - overlap_x * overlap_y) * params.doi_bins:
                raise ValueError("re-centered pass length disagrees with M")
            second = self.make_pass(points, 1, new_origin, kcode, distance)
            second_start = first_decision_cycle + 1 + params.restart
            drive += [(second_start + i, c) for i, c in enumerate(second)]
            union += second
            final = second_start + len(second) - 1 + LAT_DECIDE
            outputs.append(("D", final, decide(params, union, new_origin[0], new_origin[1], 1)))

        outputs.append(("R", final + LAT_RESULT, summarize(union, kcode, decision.recenter)))

        # Cut the event short with a reset
        if reset is not None:
            place, length = reset
            at = self.reset_cycle(place, start, first_end, first_decision_cycle, second_start, final)
            drive = [d for d in drive if d[0] <= at]
            outputs = [o for o in outputs if o[1] < at]
            self.stats[f"reset_{place}"] += 1

        for cycle, candidate in drive:
            if cycle in self.stim:
                raise ValueError(f"cycle {cycle} driven twice")
            self.stim[cycle] = (1, candidate)
        for kind, cycle, record in outputs:
            (self.decisions if kind == "D" else self.results).append((cycle, event, record))

        # Count what the event covers
        self.stats["events"] += 1
        self.stats[f"kcode_{kcode}"] += 1
        self.stats["min_gap"] += int(gap == 0 and event > 0)
        self.stats["recentered"] += decision.recenter
        nearest = min(first, key=order_key)
        winner = min(union, key=order_key)
        self.stats["rim_no_move"] += int(
            not decision.recenter and params.on_rim(nearest.gx, nearest.gy, *origin)
        )
        self.stats["late_tie_wins"] += int(winner.pass_number == 1 and winner.distance == nearest.distance)
        self.stats["late_tie_loses"] += int(
            winner is nearest and any(c.pass_number == 1 and c.distance == nearest.distance for c in union)
        )

        if reset is not None:
            self.hold_reset(at, reset[1])
            self.cycle = at + reset[1]
        else:
            self.cycle = final + 1 + params.restart
        return decision

    def reset_cycle(self, place, start, first_end, first_decision, second_start, final):
        rng = self.rng
        if place == "second" and second_start is not None:
            return rng.randint(second_start, final - LAT_DECIDE)
        if place == "between" and second_start is not None:
            return rng.randint(first_decision + 1, second_start - 1)
        if place == "decision":
            return first_end + 1
        if place == "result":
            return final + 1
        return rng.randint(start, first_end)

    def write(self, folder, name):
        folder.mkdir(parents=True, exist_ok=True)
        last = max(
            [max(self.stim)]
            + [c for c, _, _ in self.decisions]
            + [c for c, _, _ in self.results]
        )
        total = last + 2 * self.params.restart + 8

        # Stimulus, one line per active cycle
        lines = [f"{total:x}"]
        for cycle in sorted(self.stim):
            rst_n, c = self.stim[cycle]
            if c is None:
                lines.append(f"{cycle:x} {rst_n} 0 0 0 0 0 0 0 0 0 0 0 0 0")
            else:
                lines.append(
                    f"{cycle:x} {rst_n} 1 {c.index:x} {c.gx:x} {c.gy:x} {c.doi:x} "
                    f"{c.origin_x:x} {c.origin_y:x} {c.first_event} {c.first_pass} "
                    f"{c.last_pass} {c.pass_number} {c.kcode:x} {c.distance:x}"
                )
        (folder / f"{name}.stim").write_text("\n".join(lines) + "\n")

        # Expected decisions
        lines = []
        for cycle, event, d in sorted(self.decisions, key=lambda x: x[0]):
            lines.append(
                f"{cycle:x} {event:x} {d.recenter} {d.origin_x:x} {d.origin_y:x} "
                f"{d.nearest:x} {d.alt_x:x} {d.alt_y:x}"
            )
        (folder / f"{name}.dec").write_text("\n".join(lines) + "\n")

        # Expected results with all kept entries
        lines = []
        for cycle, event, r in sorted(self.results, key=lambda x: x[0]):
            entries = " ".join(f"{d:x} {i:x}" for d, i in r["entries"])
            lines.append(
                f"{cycle:x} {event:x} {r['pos_x']:x} {r['pos_y']:x} {r['doi']:x} "
                f"{r['quality']:x} {r['nearest']:x} {r['recentered']} {r['kcode']:x} "
                f"{r['k']:x} {entries}"
            )
        (folder / f"{name}.res").write_text("\n".join(lines) + "\n")
        return total


# Stimulus helpers

def pick_origin(params, rng):
    top = params.origin_max
    roll = rng.random()
    if roll < 0.25:
        return rng.choice([0, top]), rng.choice([0, top, rng.randint(0, top)])
    if roll < 0.35:
        return rng.choice([1, top - 1]), rng.randint(0, top)
    return rng.randint(0, top), rng.randint(0, top)


def pick_gap(rng, share_min=0.5, widest=40):
    return 0 if rng.random() < share_min else rng.randint(1, widest)


def repass_max(params):
    overlap = params.win - params.half
    return (params.win * params.win - overlap * overlap) * params.doi_bins


# Cases

def case_random_ties(stream, rng, scale):
    params = stream.params
    for _ in range(3000 * scale // 4):
        spread = rng.choice([0, 1, 2, 3, 7])
        base = rng.choice([0, rng.randint(0, params.dist_max - spread), params.dist_max - spread])
        stream.add_event(
            pick_origin(params, rng),
            rng.randrange(KCODE_COUNT),
            lambda *_, b=base, s=spread: b + rng.randint(0, s),
            pick_gap(rng),
        )


def case_random_wide(stream, rng, scale):
    params = stream.params
    top = params.dist_max

    def wide(*_):
        roll = rng.random()
        if roll < 0.03:
            return 0
        if roll < 0.06:
            return top
        return rng.randint(0, top)

    for _ in range(600 * scale // 4):
        stream.add_event(pick_origin(params, rng), rng.randrange(KCODE_COUNT), wide, pick_gap(rng))


def case_equal(stream, rng, scale):
    params = stream.params
    top = params.origin_max
    origins = [(0, 0), (top, top), (0, top), (top, 0), (1, 1), (top // 2, top // 2)]
    for _ in range(max(1, scale // 2)):
        for kcode in range(KCODE_COUNT):
            for origin in origins + [pick_origin(params, rng) for _ in range(4)]:
                value = rng.choice([0, params.dist_max, rng.randint(0, params.dist_max)])
                stream.add_event(origin, kcode, lambda *_, v=value: v, pick_gap(rng))


def case_decreasing(stream, rng, scale):
    params = stream.params
    span = 3 * (params.pass_len + repass_max(params)) + 8
    for event in range(160 * scale // 4):
        state = {"value": rng.randint(span, params.dist_max)}
        style = event % 3

        def falling(pass_number, ordinal, *_, state=state, style=style):
            if pass_number == 1 and ordinal == 0 and style == 1:
                state["value"] = params.dist_max
            if pass_number == 1 and style == 2:
                state["value"] += rng.randint(1, 3)
            else:
                state["value"] -= rng.randint(1, 3)
            return state["value"]

        stream.add_event(pick_origin(params, rng), event % KCODE_COUNT, falling, pick_gap(rng))


def case_increasing(stream, rng, scale):
    params = stream.params
    span = 3 * (params.pass_len + repass_max(params)) + 8
    for event in range(160 * scale // 4):
        base = rng.randint(span, params.dist_max - span)
        state = {"value": base}
        style = event % 3

        def rising(pass_number, ordinal, *_, state=state, style=style, base=base):
            if pass_number == 1 and style == 1:
                return base
            if pass_number == 1 and style == 2:
                state["value"] = base - 1 - ordinal * 2 if ordinal else base - 1
                return state["value"]
            value = state["value"]
            state["value"] += rng.randint(1, 3)
            return value

        stream.add_event(pick_origin(params, rng), event % KCODE_COUNT, rising, pick_gap(rng))


def case_cross_pass_ties(stream, rng, scale):
    params = stream.params
    last = params.win - 1
    for event in range(400 * scale // 4):
        origin = pick_origin(params, rng)
        side = rng.choice(["top", "left", "bottom", "right", "corner"])
        tx = origin[0] + rng.randint(0, last)
        ty = origin[1] + rng.randint(0, last)
        if side == "top":
            ty = origin[1]
        elif side == "bottom":
            ty = origin[1] + last
        elif side == "left":
            tx = origin[0]
        elif side == "right":
            tx = origin[0] + last
        else:
            tx = origin[0] + rng.choice([0, last])
            ty = origin[1] + rng.choice([0, last])
        td = rng.randrange(params.doi_bins)
        best = rng.randint(0, params.dist_max - 4)

        def tied(pass_number, ordinal, gx, gy, doi, tx=tx, ty=ty, td=td, best=best):
            if pass_number == 0:
                if (gx, gy, doi) == (tx, ty, td):
                    return best
                return best + rng.choice([1, 1, 2, 4])
            return best + rng.choice([0, 0, 1, 1, 2])

        stream.add_event(origin, event % KCODE_COUNT, tied, pick_gap(rng, 0.7))


def case_rim(stream, rng, scale):
    params = stream.params
    top = params.origin_max
    last = params.win - 1
    spots = sorted({0, 1, top // 2, top - 1, top})
    event = 0
    for oy in spots:
        for ox in spots:
            targets = [(ox + i, oy + j) for j in range(params.win) for i in range(params.win)]
            targets = [t for t in targets if params.on_rim(t[0], t[1], ox, oy)]
            targets += [(ox + params.half, oy + params.half), (ox + 1, oy + last - 1)]
            for tx, ty in targets:
                td = rng.randrange(params.doi_bins)
                best = rng.randint(1, params.dist_max // 2)
                late = rng.randrange(params.win * params.doi_bins) if event % 2 else -1

                def aimed(pass_number, ordinal, gx, gy, doi, tx=tx, ty=ty, td=td, best=best, late=late):
                    if pass_number == 0 and (gx, gy, doi) == (tx, ty, td):
                        return best
                    if pass_number == 1 and ordinal == late:
                        return best - 1
                    return best + rng.choice([1, 1, 2, rng.randint(1, 4096)])

                stream.add_event((ox, oy), event % KCODE_COUNT, aimed, pick_gap(rng, 0.8))
                event += 1


def case_back_to_back(stream, rng, scale):
    params = stream.params
    for event in range(500 * scale // 4):
        base = rng.randint(0, params.dist_max - 15)
        stream.add_event(
            pick_origin(params, rng),
            event % KCODE_COUNT,
            lambda *_, b=base: b + rng.randint(0, 15),
            0,
        )


def case_reset(stream, rng, scale):
    params = stream.params
    places = ["first", "decision", "between", "second", "result"]
    for event in range(150 * scale // 4):
        base = rng.randint(0, params.dist_max - 7)

        def noisy(*_, b=base):
            return b + rng.randint(0, 7)

        # Aborted event, forced to re-center for the later places
        place = places[event % len(places)]
        origin = (rng.randint(1, params.origin_max), rng.randint(1, params.origin_max))
        cut = stream.add_event(
            origin,
            rng.randrange(KCODE_COUNT),
            lambda pass_number, ordinal, *_, b=base: b if ordinal == 0 else b + 1 + rng.randint(0, 7),
            pick_gap(rng),
            reset=(place, rng.randint(1, 6)),
        )
        assert cut.recenter

        # Clean events straight after reset
        for _ in range(rng.randint(1, 2)):
            stream.add_event(pick_origin(params, rng), rng.randrange(KCODE_COUNT), noisy, rng.randint(0, 3))


CASES = {
    "random_ties": (1101, case_random_ties),
    "random_wide": (1202, case_random_wide),
    "equal": (1303, case_equal),
    "decreasing": (1404, case_decreasing),
    "increasing": (1505, case_increasing),
    "cross_pass_ties": (1606, case_cross_pass_ties),
    "rim": (1707, case_rim),
    "back_to_back": (1808, case_back_to_back),
    "reset": (1909, case_reset),
}


def build_case(params, name, folder, scale=4):
    seed, generate = CASES[name]
    stream = Stream(params, seed)
    generate(stream, random.Random(seed ^ 0x5EED), scale)
    total = stream.write(folder, name)
    return seed, total, stream.stats


def main():
    parser = argparse.ArgumentParser(description="Write stimulus and expected outputs for tb_knn")
    parser.add_argument("--build", default="default", choices=sorted(BUILDS))
    parser.add_argument("--case", action="append", choices=sorted(CASES))
    parser.add_argument("--scale", type=int, default=4, help="event count in quarters of the full case")
    parser.add_argument("--out", type=Path, required=True)
    args = parser.parse_args()

    params = Params(*BUILDS[args.build])
    print(f"knn_ref: {args.build} {params.describe()}", flush=True)
    for name in args.case or list(CASES):
        seed, total, stats = build_case(params, name, args.out, args.scale)
        print(f"knn_ref: {name} seed {seed} cycles {total} {dict(sorted(stats.items()))}", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
