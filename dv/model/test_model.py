#!/usr/bin/env python3
"""Reference model self-test."""

import math
import os
import sys
import time
from fractions import Fraction

# Cap BLAS threads because other jobs share the machine
os.environ.setdefault("OPENBLAS_NUM_THREADS", "2")
os.environ.setdefault("OMP_NUM_THREADS", "2")

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import knn_exact
import library
import light
import readout
import thy_model as model
from thy_model import Command

failures = []
passes = []


def check(name, condition, detail=""):
    status = "ok  " if condition else "FAIL"
    print(f"  {status} {name} {detail}", flush=True)
    if not condition:
        failures.append(name)
    else:
        passes.append(name)


def section(title):
    print(title, flush=True)
    return time.perf_counter()


def done(start):
    print(f"  took {time.perf_counter() - start:.2f} s", flush=True)


def round_half_up(value):
    return math.floor(Fraction(value) + Fraction(1, 2))


# N_CH, NORM_STEPS, P, PASS_LEN, G, L1 and II per build
SCHEDULES = {
    "6,16,5,1": (36, 3, 20, 25, 10, 57, 35),
    "8,32,7,4": (64, 4, 21, 196, 10, 229, 206),
    "12,48,9,4": (144, 9, 26, 324, 11, 363, 335),
    "7,20,9,3": (49, 4, 21, 243, 10, 276, 253),
    "12,16,5,1": (144, 9, 26, 25, 11, 64, 36),
}
PKG_LATENCIES = ("LAT_HEAD", "LAT_NORM_BASE", "NORM_LANES", "LAT_COARSE", "LAT_REF", "LAT_DECIDE",
                 "LAT_RESULT", "LAT_OUT")


def test_sizes():
    start = section("derived sizes")
    params = model.Params()
    got = (params.n_ch, params.beats, params.esum_w, params.pat_w, params.lib_banks,
           params.lib_depth, params.idx_w, params.pass_len, params.dist_w, params.tree,
           params.sched_p, params.sched_g, params.l1, params.ii, params.ku)
    check("default set", got == (64, 16, 18, 512, 2, 4096, 12, 196, 23, 3, 21, 10, 229, 206, 8192),
          str(got))
    small = model.Params(6, 16, 5, 1)
    check("6,16,5,1", (small.n_ch, small.beats, small.esum_w, small.lib_banks, small.idx_w,
                       small.pass_len, small.dist_w, small.tree, small.ku)
          == (36, 9, 18, 2, 8, 25, 23, 3, 10923))
    large = model.Params(12, 48, 9, 4)
    check("12,48,9,4", (large.n_ch, large.beats, large.esum_w, large.lib_banks, large.idx_w,
                        large.pass_len, large.dist_w, large.tree, large.pat_stride)
          == (144, 36, 20, 5, 14, 324, 25, 4, 256))
    check("PARAM register", params.register_value() == 8 | (32 << 4) | (7 << 10) | (4 << 14))

    # Check the norm steps and the schedule against the worked figures
    for text, figures in SCHEDULES.items():
        sized = model.Params.parse(text)
        got = (sized.n_ch, sized.norm_steps, sized.sched_p, sized.pass_len, sized.sched_g,
               sized.l1, sized.ii)
        check(f"schedule at {text}", got == figures, str(got))

    # Compare the schedule with the latencies in thy_pkg, with LAT_NORM worked out per build
    pkg = model.PKG
    missing = [name for name in PKG_LATENCIES if name not in pkg]
    check("thy_pkg latency literals", not missing, f"(not found: {' '.join(missing)})" if missing else "")
    if not missing:
        for text in SCHEDULES:
            sized = model.Params.parse(text)
            lat_norm = pkg["LAT_NORM_BASE"] + model.ceil_div(sized.n_ch, pkg["NORM_LANES"])
            stages = (pkg["LAT_HEAD"] + lat_norm + pkg["LAT_COARSE"],
                      pkg["LAT_REF"] + 1 + sized.tree + pkg["LAT_DECIDE"],
                      pkg["LAT_RESULT"] + pkg["LAT_OUT"])
            check(f"thy_pkg latencies give P, G and the tail at {text}",
                  stages == (sized.sched_p, sized.sched_g, 3), f"(LAT_NORM {lat_norm}, {stages})")
    for ch_side in range(6, 13):
        energy_max = ch_side * ch_side * 4095
        sized = model.Params(ch_side, 16, 5, 1)
        if energy_max >= 1 << sized.esum_w or energy_max >= 1 << 20:
            check(f"energy sum fits at CH_SIDE {ch_side}", False)
        if sized.n_ch * 255 ** 2 >= 1 << sized.dist_w:
            check(f"distance fits at CH_SIDE {ch_side}", False)
    check("energy and distance widths at every CH_SIDE", True)
    done(start)


def test_reciprocal():
    start = section("reciprocal")
    seeds = [round_half_up(Fraction(2 ** 17) / (1 + Fraction(2 * i + 1, 256))) for i in range(128)]
    check("seed table", seeds == model.SEED, f"(SEED[0] {model.SEED[0]}, SEED[127] {model.SEED[127]})")
    for width in (18, 19, 20):
        energy = np.arange(1, 1 << width, dtype=np.int64)
        shift, recip = model.reciprocal_array(energy, width)
        x = (energy << shift) >> (width - 16)
        error = recip - 2.0 ** 32 / x
        check(f"whole range at ESUM_W {width}",
              error.min() > -3 and error.max() < 1 and recip.max() <= model.RECIP_MAX
              and (x >= 1 << 15).all() and (x < 1 << 16).all(),
              f"(Y1 - 2**32/x from {error.min():.3f} to {error.max():.3f})")
        sample = [1, 2, 3, 255, 4095, 65535, 65536, (1 << width) - 1]
        sample += list(np.random.default_rng(width).integers(1, 1 << width, 200))
        same = all(model.reciprocal(int(e), width) == (int(shift[e - 1]), int(recip[e - 1]))
                   for e in sample)
        check(f"scalar and vector agree at ESUM_W {width}", same)
    done(start)


def test_normalize(rng):
    start = section("normalization and centroid")
    params = model.Params()
    worst = 0
    ratio_error = 0.0
    for trial in range(3000):
        kind = trial % 3
        if kind == 0:
            calibrated = rng.integers(0, 4096, params.n_ch)
        elif kind == 1:
            calibrated = rng.integers(0, 200, params.n_ch) * (rng.random(params.n_ch) < 0.5)
        else:
            calibrated = np.floor(rng.exponential(300, params.n_ch)).astype(np.int64)
        calibrated = np.minimum(calibrated, 4095)
        energy = int(calibrated.sum())
        if energy == 0:
            continue
        shift, recip = model.reciprocal(energy, params.esum_w)
        query = model.normalize(params, calibrated, shift, recip)
        if query.max() < 255:
            worst = max(worst, abs(int(query.sum()) - 512))
            ratio_error = max(ratio_error, float(np.abs(query - 512.0 * calibrated / energy).max()))
    check("n sum near 512", worst <= params.n_ch // 2 + 2, f"(worst {worst})")

    # Truncating qn to 12 bits costs up to a quarter LSB on top of the rounding
    check("n near 512 cal / E", ratio_error < 0.76, f"(worst {ratio_error:.3f} LSB)")

    # Single channel events saturate at 255 and land in their own cell
    placed = True
    for channel in range(params.n_ch):
        calibrated = np.zeros(params.n_ch, dtype=np.int64)
        calibrated[channel] = 1000
        shift, recip = model.reciprocal(1000, params.esum_w)
        query = model.normalize(params, calibrated, shift, recip)
        cell_x, cell_y = model.centroid_cells(params, calibrated[None, :], [shift], [recip])
        row, col = divmod(channel, params.ch_side)
        ideal_x = (2 * col + 1) * 32 / params.ch_side
        ideal_y = (2 * row + 1) * 32 / params.ch_side
        placed &= query[channel] == 255 and query.sum() == 255
        placed &= abs(int(cell_x[0]) - ideal_x) <= 1 and abs(int(cell_y[0]) - ideal_y) <= 1
    check("one-channel events", placed)
    uniform = np.full(params.n_ch, 100)
    cell_x, cell_y = model.centroid_cells(params, uniform[None, :])
    check("uniform event at the centre cell", int(cell_x[0]) in (31, 32) and int(cell_y[0]) in (31, 32),
          f"({int(cell_x[0])}, {int(cell_y[0])})")
    cells = model.cell_function(params)(np.stack([uniform, np.zeros(params.n_ch, dtype=np.int64)]))
    check("batched cell function", list(cells[0]) == [int(cell_x[0]), 0])
    done(start)


def test_window():
    start = section("window and passes")
    for params in (model.Params(), model.Params(6, 16, 5, 1), model.Params(9, 20, 9, 3)):
        first_ok = True
        for point in range(params.grid):
            origin = model.window_origin(params, point)
            first_ok &= 0 <= origin <= params.grid - params.win
            first_ok &= origin <= point < origin + params.win
        indices = model.pass_indices(params, (0, 0))
        ordered = indices == sorted(indices) and len(indices) == params.pass_len
        lengths_ok = True
        largest = 0
        for dx in range(-params.half, params.half + 1):
            for dy in range(-params.half, params.half + 1):
                first = (params.half, params.half)
                second = (first[0] + dx, first[1] + dy)
                visited = model.pass_indices(params, second, skip=first)
                overlap = set(visited) & set(model.pass_indices(params, first))
                lengths_ok &= len(visited) == model.repass_length(params, first, second)
                lengths_ok &= not overlap and visited == sorted(visited)
                largest = max(largest, len(visited))
        expected_largest = (params.win ** 2 - (params.win - params.half) ** 2) * params.doi_bins
        check(f"{params.text()} origins, order and M", first_ok and ordered and lengths_ok
              and largest == expected_largest, f"(largest M {largest})")
    check("grid point clamp", model.grid_point(model.Params(), 0x3F3F) == (31, 31)
          and model.grid_point(model.Params(), 0x0A05) == (5, 10))
    done(start)


def test_selector(rng):
    start = section("selector")
    agree = True
    for trial in range(500):
        count = int(rng.integers(1, 300))
        indices = rng.permutation(4096)[:count]
        values = rng.integers(0, 20 if trial % 2 else 100000, count)
        selector = model.Selector(12)
        for index, distance in zip(indices, values):
            selector.insert(distance, index)
        expected = sorted(zip(values.tolist(), indices.tolist()))[:16]
        agree &= selector.entries() == [(index, distance) for distance, index in expected]
    check("streaming selector equals sorted()", agree)
    check("k from kcode", [model.k_of(code) for code in range(8)] == [1, 2, 4, 8, 16, 16, 16, 16])
    done(start)


def reference_time(tables, stamps, hits, offset):
    used = [c for c in range(len(stamps)) if hits[c] and not tables.mask[c]]
    if not used:
        return 0, 0
    corrected = [(int(stamps[c]) + int(tables.skew[c])) % (1 << 20) for c in used]

    # Unwrap around the lowest-numbered channel
    reference = corrected[0]
    unwrapped = sorted(reference + ((stamp - reference + (1 << 19)) % (1 << 20)) - (1 << 19)
                       for stamp in corrected)
    taken = unwrapped[:4]
    mean = Fraction(sum(taken), len(taken))
    return (round_half_up(mean) - offset) % (1 << 20), 1


def test_time(rng):
    start = section("time")
    params = model.Params()
    tables = model.Tables(params, np.zeros((params.lib_depth, params.n_ch)), np.zeros(4096),
                          np.zeros(params.lib_depth), np.zeros(params.n_ch), np.zeros(params.n_ch),
                          np.zeros(params.n_ch, dtype=bool), rng.integers(-300, 301, params.n_ch))
    tables.offsets[7] = -1234
    tables.offsets[8] = 32767
    cases = 0
    agree = True
    for trial in range(4000):
        hits = np.zeros(params.n_ch, dtype=bool)
        count = trial % 7
        hits[rng.permutation(params.n_ch)[:count]] = True
        tables.mask[:] = rng.random(params.n_ch) < 0.05
        centre = int(rng.integers(0, 1 << 20)) if trial % 3 else (1 << 20) - 2
        stamps = (centre + rng.integers(-300, 301, params.n_ch)) % (1 << 20)
        nearest = int(rng.choice([0, 7, 8]))
        got = model.event_time(tables, stamps, hits, nearest)
        agree &= got == reference_time(tables, stamps, hits, int(tables.offsets[nearest]))
        cases += 1
    check("time against exact rounding", agree, f"({cases} events)")

    # Named wrap case: 1048574, 1048575, 0, 1 averages to 0 after rounding half up
    tables.skew[:] = 0
    tables.mask[:] = False
    stamps = np.zeros(params.n_ch, dtype=np.int64)
    hits = np.zeros(params.n_ch, dtype=bool)
    for channel, stamp in zip((3, 9, 12, 40), (1048574, 1048575, 0, 1)):
        stamps[channel] = stamp
        hits[channel] = True
    # The constant multiply for three stamps rounds half up over the whole spread range
    spread = np.arange(3 << 20, dtype=np.int64)
    check("three-stamp multiply", np.array_equal(((spread + 1) * model.THIRD) >> 24,
                                                 (2 * spread + 3) // 6))
    check("four stamps across the wrap", model.event_time(tables, stamps, hits, 0) == (0, 1))
    hits[40] = False
    check("three stamps across the wrap", model.event_time(tables, stamps, hits, 0) == (1048575, 1))
    check("offset subtraction wraps", model.event_time(tables, stamps, hits, 8)
          == ((1048575 - 32767) % (1 << 20), 1))
    check("no hit", model.event_time(tables, stamps, np.zeros(params.n_ch, dtype=bool), 0) == (0, 0))
    done(start)


def test_record():
    start = section("record and tables")
    fields = dict(pos_x=0xFFFF, pos_y=0x1234, time=0xFFFFF, time_valid=1, recentered=1, doi=63,
                  sat_count=144, energy=0xABCDE, nearest=9215, quality=(1 << 25) - 1)
    record = model.pack_record(**fields)
    check("record round trip", model.unpack_record(record) == fields and record >> 127 == 0)
    check("record bit positions", model.pack_record(0, 0, 0, 1, 0, 0, 0, 0, 0, 0) == 1 << 52
          and model.pack_record(0, 0, 0, 0, 0, 0, 0, 0, 0, 1) == 1 << 102)

    # Load lines written back give the same tables
    params = model.Params(7, 16, 5, 3)
    rng = np.random.default_rng(3)
    tables = model.Tables(params, rng.integers(0, 256, (params.lib_depth, params.n_ch)),
                          rng.integers(0, 1 << 14, 4096), rng.integers(-32768, 32768, params.lib_depth),
                          rng.integers(0, 4096, params.n_ch), rng.integers(0, 65536, params.n_ch),
                          rng.random(params.n_ch) < 0.2, rng.integers(-32768, 32768, params.n_ch))
    blank = model.Tables(params, np.zeros((params.lib_depth, params.n_ch)), np.zeros(4096),
                         np.zeros(params.lib_depth), np.zeros(params.n_ch), np.zeros(params.n_ch),
                         np.zeros(params.n_ch, dtype=bool), np.zeros(params.n_ch))
    for address, data, strobe in tables.load_lines():
        blank.write_word(address, data, strobe)
    check("load lines round trip", blank.equal(tables))
    blank.write_word(0x400008, 0xFFFF_FFFF_FFFF_FFFF, 0x02)
    check("byte strobes and field masks", int(blank.correction[1]) == (0x3F00 | (int(tables.correction[1]) & 0x3F)))
    check("library padding ignored", blank.read_word(48) & ~((1 << 8) - 1) == 0)

    # Burst refusal rules
    refused = [tables.burst_refused(0x400000, 3, 1, 3), tables.burst_refused(0x400000, 3, 0, 3),
               tables.burst_refused(0x400000, 3, 1, 2), tables.burst_refused(0x400004, 0, 1, 3),
               tables.burst_refused(0x400FF8, 1, 1, 3), tables.burst_refused(0x700000, 0, 1, 3),
               tables.burst_refused(0x600000 + 8 * (params.n_ch - 1), 1, 1, 3),
               tables.burst_refused(0x600000 + 8 * (params.n_ch - 1), 0, 1, 3)]
    check("burst refusal", refused == [None, "burst type", "size", "alignment", "4 KB crossing",
                                       "unmapped", "past the table", None], str(refused))
    done(start)


def test_search(rng):
    start = section("search against brute force")
    params = model.Params(6, 16, 5, 2)
    geometry = light.Params(6, 16, 2)
    patterns = library.build_library(geometry, rng, n_events=6)
    correction = library.build_correction(geometry, model.cell_function(params), rng, n_events=2,
                                          batched=True)
    module = light.make_module(geometry, rng)
    mask = np.zeros(params.n_ch, dtype=bool)
    mask[[4, 20]] = True
    tables = model.Tables(params, patterns, correction, np.zeros(params.lib_depth),
                          module.pedestal_table(), module.gain_table(), mask, module.skew_table())
    events = light.simulate(geometry, module, rng, 60)
    agree = True
    recentered = 0
    for charges in events.charges:
        calibrated, _ = model.calibrate(tables, charges)
        energy = int(calibrated.sum())
        result = model.search(params, tables, calibrated, energy, 2)

        # Brute force over the union of the visited windows
        visited = set(model.pass_indices(params, result.origin))
        if result.recentered:
            visited |= set(model.pass_indices(params, result.second_origin))
            recentered += 1
        keyed = []
        for index in sorted(visited):
            distance = sum((int(result.query[c]) - int(patterns[index, c])) ** 2
                           for c in range(params.n_ch) if not mask[c])
            keyed.append((distance, index))
        keyed.sort()
        agree &= [(i, d) for d, i in keyed[:16]] == result.entries
        agree &= result.nearest == keyed[0][1] and result.quality == keyed[0][0]
        gx = [params.coordinates(i)[0] for _, i in keyed[:4]]
        agree &= result.pos_x == ((2 * sum(gx) + 4) * 26214 + 2 ** 8) >> 9
    check("selector keeps the 16 nearest of the visited windows", agree,
          f"({len(events)} events, {recentered} re-centered)")
    done(start)


def test_accuracy(cache):
    start = section("agreement with exhaustive kNN")
    import gen_tests
    params = model.Params()
    test = gen_tests.Test("accuracy", params, 7, cache)
    side = test.geometry.side
    frames = test.light_frames(300, p_compton=0.0, xy_box=(0.1 * side, 0.9 * side, 0.1 * side, 0.9 * side))
    queries = []
    nearest = []
    for frame in frames:
        record, result = test.result(frame)
        queries.append(result.query)
        nearest.append(result.nearest)
    exact = knn_exact.knn(test.geometry, np.array(queries), test.tables.library, 1)
    same = float(np.mean(exact.index[:, 0] == np.array(nearest)))
    check("k = 1 nearest equals exhaustive search", same >= 0.95, f"({100 * same:.1f}%)")
    done(start)


def run_block(params, tables, commands, **config):
    return model.Block(params, tables, **config).run(commands)


def beat_commands(cycle, beats):
    return [Command(cycle, "BEAT", [tdata, tuser, int(tlast)]) for tdata, tuser, tlast in beats]


def test_cycles(cache):
    start = section("cycle model")
    import gen_tests
    params = model.Params()
    test = gen_tests.Test("cycles", params, 9, cache)
    side = test.geometry.side
    frames = test.light_frames(40, p_compton=0.0,
                               xy_box=(0.3 * side, 0.7 * side, 0.3 * side, 0.7 * side))
    single = [f for f in frames if not test.result(f)[1].recentered]
    tables = test.tables

    # One event on an idle block
    commands = beat_commands(10, single[0].beats()) + [Command(0, "SINK", [1]), Command(600, "END")]
    run = run_block(params, tables, commands)
    leave = run.records[0].leave
    check("idle latency is L1", leave == 10 + params.beats - 1 + params.l1, f"(cycle {leave})")
    event = run.records[0]
    check("launch and take cycles", event.take == event.last + 7 and event.launch == event.last + 21,
          f"(take {event.take}, launch {event.launch}, last {event.last})")

    # APPLY reaches first beats from w + 2
    for offset, kcode in ((1, 0), (2, 3)):
        commands = [Command(0, "SINK", [1]), Command(100, "APBW", [model.REG["CFG_K"], 3]),
                    Command(102, "APBW", [model.REG["CTRL"], 3])]
        commands += beat_commands(103 + offset, single[1].beats()) + [Command(900, "END")]
        run = run_block(params, tables, commands)
        check(f"first beat at w + {offset} uses kcode {kcode}", run.records[0].config[1] == kcode)

    # Nineteen frames at line rate drop exactly the last one
    burst = []
    for frame in frames[:19]:
        burst += frame.beats()
    commands = beat_commands(10, burst) + [Command(0, "SINK", [1]), Command(3000, "END")]
    run = run_block(params, tables, commands)
    check("19 frames at line rate drop the last", run.counters["CNT_DROP_FULL"] == 1
          and run.frames[18].outcome == "dropped full")

    # A slot freed by launch is not free for a first beat in the same cycle
    for offset, outcome in ((0, "dropped full"), (1, "output")):
        early = []
        for frame in frames[:4]:
            early += frame.beats()
        burst = []
        for frame in frames[4:20]:
            burst += frame.beats()
        commands = beat_commands(10, early) + beat_commands(700, burst)
        commands += beat_commands(3002 + offset, frames[20].beats())
        commands += [Command(0, "SINK", [0]), Command(3000, "SINK", [1]), Command(9000, "END")]
        run = run_block(params, tables, commands)
        launch = run.frames[4].launch
        check(f"first beat in the launch cycle + {offset}", launch == 3002
              and run.frames[20].outcome == outcome, f"(launch {launch}, {run.frames[20].outcome})")

    # Credits stop launches while the sink is stalled
    spaced = []
    for number, frame in enumerate(single[:8]):
        spaced += beat_commands(10 + 300 * number, frame.beats())
    commands = spaced + [Command(0, "SINK", [0]), Command(5000, "SINK", [1]), Command(7000, "END")]
    run = run_block(params, tables, commands)
    launches = [e.launch for e in run.records]
    fifth = run.records[4]
    check("four launches before the sink is ready", sum(a < 5000 for a in launches) == 4)
    check("next launch two cycles after a credit returns", fifth.launch == 5000 + 2,
          f"(launch {fifth.launch})")
    check("records leave from the sink's first ready cycle", run.records[0].leave == 5000)

    # Orphans after a reset count one order error
    commands = beat_commands(10, single[2].beats()) + [Command(0, "SINK", [1]),
                                                        Command(16, "RESET", [4]),
                                                        Command(600, "END")]
    run = run_block(params, tables, commands)
    check("frame cut by reset is one order error", run.counters["CNT_ERR_ORDER"] == 1
          and run.counters["CNT_ACCEPTED"] == 1 and run.frames[-1].first == 16 + 4 + 1)

    # Load abort is counted once and LOAD_READY follows the drain
    commands = beat_commands(10, single[3].beats()) + beat_commands(30, single[4].beats()[:5])
    commands += [Command(0, "SINK", [1]), Command(36, "APBW", [model.REG["CTRL"], 5]),
                 Command(2000, "END")]
    run = run_block(params, tables, commands)
    write = run.records[0].write
    rise = run.load_ready_rise(0)
    check("open frame aborted once", run.counters["CNT_DROP_LOAD"] == 1
          and run.frames[1].outcome.startswith("dropped load"))
    check("LOAD_READY after the last FIFO write", rise == write + 2, f"(write {write}, rise {rise})")
    done(start)


def test_burst_end(cache):
    start = section("load port holds and resets at a burst's end")
    import gen_tests
    params = model.Params(6, 16, 5, 1)
    test = gen_tests.Test("holds", params, 5, cache)
    tables = test.tables
    offset = model.PKG["REGION_OFFSET"]
    words = list(range(1, 33))

    def load_mode_run(extra, clear=True):
        commands = [Command(0, "SINK", [1]), Command(10, "APBW", [model.REG["CTRL"], 5])]
        if clear:
            commands.append(Command(30, "APBW", [model.REG["CTRL"], 1]))
        burst = Command(20, "AXIW", [0, offset, 31, model.INCR, model.SIZE_8, model.AUTO, words])
        commands += [Command(20, "AXIHOLDRESP", [20 + model.axi_window(31) + 1]), burst]
        commands += extra + [Command(2000, "END")]
        run = run_block(params, tables, commands)
        return run, burst

    # A held response ends the burst in its cycle exactly
    end = 20 + model.axi_window(31) + 1
    run, burst = load_mode_run([])
    check("held response gives the exact end", burst.end == end and run.timeline[end][2] is True
          and run.timeline[end + 1][2] is False, f"(end {burst.end})")

    # A reset in the response cycle cuts the burst and leaves the tables undefined
    run, burst = load_mode_run([Command(end, "RESET", [2])])
    check("reset at the response cuts the burst", run.block.cut_bursts == [(end, "AXIW", 20)]
          and burst.args[5] == model.SLVERR and len(run.block.unwritten) > 0)

    # A reset in the cycle after it keeps the written words once LOAD_REQ is clear
    run, burst = load_mode_run([Command(end + 1, "RESET", [2])])
    check("reset after the response keeps the tables", not run.block.cut_bursts
          and burst.args[5] == model.OKAY and not run.block.unwritten
          and run.tables.read_word(offset + 8) == 2)
    run, burst = load_mode_run([Command(end + 1, "RESET", [2])], clear=False)
    check("reset after the response in load mode leaves the tables undefined",
          not run.block.cut_bursts and len(run.block.unwritten) > 0)

    # A held W beat must wait for the earlier beats, and early wlast needs a later beat
    for kind, args in (("AXIHOLDW", [31, 25]), ("AXIWLAST", [31])):
        commands = [Command(20, kind, args),
                    Command(20, "AXIW", [0, offset, 31, model.INCR, model.SIZE_8, model.AUTO,
                                         words]),
                    Command(900, "END")]
        try:
            run_block(params, tables, commands)
            refused = False
        except model.StimulusError:
            refused = True
        check(f"{kind} {args[0]} refused", refused)

    # A held R beat fixes the earliest end, and it must come after the beat is surely offered
    held = 20 + model.axi_window(4) + 1
    read = Command(20, "AXIR", [0, offset, 31, model.INCR, model.SIZE_8, model.AUTO, model.AUTO])
    commands = [Command(10, "APBW", [model.REG["CTRL"], 5]), Command(20, "AXIHOLDR", [4, held]),
                read, Command(held - 1, "RESET", [1]), Command(2000, "END")]
    run = run_block(params, tables, commands)
    check("reset before a held R beat cuts the read", run.block.cut_bursts == [(held - 1, "AXIR", 20)]
          and read.args[5] == model.SLVERR and read.args[6] == [0] * 32)
    commands[1] = Command(20, "AXIHOLDR", [4, held - 1])
    try:
        run_block(params, tables, commands)
        refused = False
    except model.StimulusError:
        refused = True
    check("AXIHOLDR before the beat is surely offered refused", refused)

    # The planner lands an APB access queued inside a reset two cycles after it
    test.reset(100, 4)
    test.add(101, "APBW", model.REG["CFG_K"], 1)
    planned = test._apb_cycle(101)
    test.add(104, "APBW", model.REG["CFG_K"], 2)
    behind = test._apb_cycle(104)
    check("APB access queued inside a reset", (planned, behind) == (106, 108),
          f"(cycles {planned} and {behind})")
    done(start)


def test_readout():
    start = section("framing helpers")
    params = model.Params(7, 16, 5, 1)
    rng = np.random.default_rng(4)
    charges = rng.integers(0, 4096, params.n_ch)
    stamps = rng.integers(0, 1 << 20, params.n_ch)
    hits = rng.random(params.n_ch) < 0.5
    beats = readout.frame(charges, stamps, hits)
    back = model.frame_channels(params, beats)
    check("frame channels from beats", np.array_equal(back[0], charges)
          and np.array_equal(back[1], stamps) and np.array_equal(back[2], hits))
    done(start)


def main():
    cache = os.environ.get("THY_MODEL_CACHE", os.path.join(os.path.dirname(os.path.abspath(__file__)),
                                                           "..", "..", "build", "cache"))
    begin = time.perf_counter()
    rng = np.random.default_rng(2)
    test_sizes()
    test_reciprocal()
    test_normalize(rng)
    test_window()
    test_selector(rng)
    test_time(rng)
    test_record()
    test_readout()
    test_search(rng)
    test_accuracy(cache)
    test_cycles(cache)
    test_burst_end(cache)
    print(f"total {time.perf_counter() - begin:.1f} s")
    print(f"model: {len(passes)} passed, {len(failures)} failed", flush=True)
    if failures:
        print(f"model: FAIL {', '.join(failures)}")
        sys.exit(1)


if __name__ == "__main__":
    main()
