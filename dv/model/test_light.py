#!/usr/bin/env python3
"""Light model self-test."""

import os
import sys
import time

# Cap BLAS threads because other jobs share the machine
os.environ.setdefault("OPENBLAS_NUM_THREADS", "2")
os.environ.setdefault("OMP_NUM_THREADS", "2")

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import knn_exact
import library
import light
import readout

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
    print(f"{title}", flush=True)
    return time.perf_counter()


def done(start):
    print(f"  took {time.perf_counter() - start:.2f} s", flush=True)


def ideal_calibration(module, charges, mask):
    calibrated = np.maximum(charges - module.pedestal_table().astype(np.int64), 0)
    calibrated = (calibrated * module.gain_table().astype(np.int64)) >> 15
    calibrated[:, mask] = 0
    return np.minimum(calibrated, 4095)


def test_light(params, rng):
    start = section("light model")
    module = light.make_module(params, rng)
    events = light.simulate(params, module, rng, 20000)
    done(start)

    # Check central photopeak energy
    centre = params.side / 2
    central = (np.abs(events.site1[:, 0] - centre) < 8) & (np.abs(events.site1[:, 1] - centre) < 8)
    single = central & ~events.compton
    total = events.photons[single].sum(axis=1)
    low, median, high = np.percentile(total, [5, 50, 95])
    check("central photon sum", 2000 <= median <= 3000 and low > 1500 and high < 3500,
          f"(5/50/95%: {low:.0f} {median:.0f} {high:.0f})")

    # Check Compton sites and fraction
    fraction = events.compton.mean()
    check("Compton fraction", abs(fraction - 0.3) < 0.015, f"({fraction:.4f})")
    inside = np.all((events.site2 >= 0) & (events.site2 <= [params.side, params.side, params.thickness]))
    check("second sites inside", inside)
    energy1 = events.energy1[events.compton]
    check("Compton split", energy1.min() >= 50 and energy1.max() <= 340
          and np.allclose(events.energy, 511.0))
    gap = np.linalg.norm(events.site2 - events.site1, axis=1)[events.compton].mean()
    check("site distance", 5.0 < gap < 10.0, f"(mean {gap:.2f} mm)")

    # Check depth distribution
    depth = events.site1[:, 2]
    check("depth from top", depth.min() >= 0 and depth.max() <= params.thickness
          and 8.5 < depth.mean() < 10.5, f"(mean z {depth.mean():.2f} mm)")

    # Compare Anger centroid with truth
    single = ~events.compton
    centroid = light.anger_centroid(params, events.photons[single])
    truth = events.site1[single, :2]
    correlation = [np.corrcoef(centroid[:, axis], truth[:, axis])[0, 1] for axis in range(2)]
    check("centroid follows position", min(correlation) > 0.95,
          f"(corr x {correlation[0]:.3f} y {correlation[1]:.3f})")
    slope = np.polyfit(truth[:, 0], centroid[:, 0], 1)[0]
    check("centroid compressed", 0.3 < slope < 1.0, f"(slope {slope:.2f})")

    # Check charge, stamp and hit ranges
    check("charge range", events.charges.min() >= 0 and events.charges.max() <= 4095,
          f"(saturated {np.mean(events.charges == 4095):.2e})")
    check("stamp range", events.stamps.min() >= 0 and events.stamps.max() < light.STAMP_MOD)
    check("hit threshold", np.array_equal(events.hits, events.photons >= 3))
    wraps = np.mean(events.t_true > light.STAMP_MOD - 1000)
    check("true time spans wrap", 0 < wraps < 0.01, f"({wraps:.4f} within 1000 LSB of wrap)")

    # Compare deskewed stamps with truth
    hit = events.hits & (events.photons > 200)
    residual = (events.stamps - events.t_true[:, None] + module.skew_table()) % light.STAMP_MOD
    residual = np.where(residual >= light.STAMP_MOD // 2, residual - light.STAMP_MOD, residual)[hit]
    check("stamp residual", 0 < residual.mean() < 40 and residual.std() < 20,
          f"(mean {residual.mean():.1f} std {residual.std():.1f} LSB)")

    # Check calibration tables
    gain_check = module.gain_table() / 32768.0 * module.gain
    check("gain table", np.allclose(gain_check, 1.6, atol=1e-3))
    words = module.channel_words(np.arange(params.n_ch) == 5)
    word = words[5]
    check("channel word", (word & 0xFFF) == module.pedestal[5]
          and (word >> 16) & 0xFFFF == module.gain_table()[5] and (word >> 32) & 1 == 1
          and np.int16(np.uint16(word >> 48)) == -module.skew[5] and (words[4] >> 32) & 1 == 0)

    # Check scatter option
    scatter = light.simulate(params, module, rng, 5000, scatter_fraction=0.5)
    share = scatter.scattered.mean()
    energies = scatter.energy[scatter.scattered]
    check("scatter fraction", abs(share - 0.5) < 0.03 and energies.min() >= 150
          and energies.max() <= 511, f"({share:.3f})")
    ratio = scatter.photons[scatter.scattered].sum() / scatter.energy[scatter.scattered].sum()
    ratio_full = scatter.photons[~scatter.scattered].sum() / scatter.energy[~scatter.scattered].sum()
    check("light scales with energy", abs(ratio / ratio_full - 1) < 0.05)

    # Check fixed position and uniform depth
    fixed = light.simulate(params, module, rng, 100, xyz=(10.0, 20.0, 3.0), p_compton=0.0)
    check("fixed position", np.all(fixed.site1 == [10.0, 20.0, 3.0]) and not fixed.compton.any())
    uniform = light.simulate(params, module, rng, 5000, depth="uniform", p_compton=0.0)
    check("uniform depth", abs(uniform.site1[:, 2].mean() - 7.5) < 0.3)
    return module, events


def test_frames(rng):
    start = section("readout frames")
    for ch_side in (6, 7, 8, 12):
        params = light.Params(ch_side=ch_side)
        module = light.make_module(params, rng)
        events = light.simulate(params, module, rng, 200)
        frames = readout.event_frames(events)
        ok = True
        for i, beats in enumerate(frames):
            charges, stamps, hits = readout.deframe(beats, params.n_ch)
            ok &= np.array_equal(charges, events.charges[i]) and np.array_equal(stamps, events.stamps[i])
            ok &= np.array_equal(hits, events.hits[i]) and len(beats) == params.beats
            ok &= all(beat[1] >> 4 == 4 * b for b, beat in enumerate(beats))
            ok &= [beat[2] for beat in beats] == [0] * (len(beats) - 1) + [1]
        check(f"round trip {ch_side}x{ch_side}", ok, f"({params.beats} beats)")

    # Build faulty frames
    params = light.Params()
    module = light.make_module(params, rng)
    events = light.simulate(params, module, rng, 2)
    first, second = readout.event_frames(events)
    cases = {
        "missing tlast": readout.without_tlast(first),
        "early tlast": readout.truncated(first, 5),
        "wrong channel": readout.with_wrong_channel(first, 3),
    }
    for name, beats in cases.items():
        try:
            readout.deframe(beats, params.n_ch)
            check(name, False, "(accepted)")
        except ValueError as error:
            check(name, True, f"({error})")
    truncated = readout.truncated(first, 5)
    check("early tlast shape", len(truncated) == 5 and truncated[-1][2] == 1)
    wrong = readout.with_wrong_channel(first, 3)
    check("wrong channel value", wrong[3][1] >> 4 == 16 and wrong[3][1] & 0xF == first[3][1] & 0xF)
    cut = readout.cut_by_next(first, 7, second)
    check("cut by next frame", len(cut) == 7 + len(second) and cut[7][1] >> 4 == 0
          and all(beat[2] == 0 for beat in cut[:7]) and cut[7:] == second)
    done(start)


def test_library(params, rng):
    start = section("library")
    lib = library.build_library(params, rng)
    elapsed = time.perf_counter() - start
    check("library shape", lib.shape == (params.lib_depth, params.n_ch) and lib.dtype == np.uint8)
    sums = lib.astype(int).sum(axis=1)
    clipped = (lib == 255).any(axis=1)
    check("unclipped sums near 512", np.all(np.abs(sums[~clipped] - 512) <= params.n_ch // 2 + 1),
          f"({sums[~clipped].min()}..{sums[~clipped].max()})")
    check("clipped sums below 512", np.all(sums[clipped] <= 512 + params.n_ch // 2),
          f"({clipped.mean():.3f} of patterns hold a 255)")

    # Find peaks under the nearest SiPM in DOI bin 0
    gx, gy, doi = library.pattern_coordinates(params, np.arange(params.lib_depth))
    x = (gx + 0.5) * params.grid_pitch
    y = (gy + 0.5) * params.grid_pitch
    nearest = (y // params.sipm_pitch).astype(int) * params.ch_side + (x // params.sipm_pitch).astype(int)
    peak = lib.argmax(axis=1)
    share = np.mean(peak[doi == 0] == nearest[doi == 0])
    check("peak under nearest SiPM", share > 0.95, f"({share:.3f} of DOI bin 0)")

    # Check peak column along each row
    rows = peak.reshape(params.grid, params.grid, params.doi_bins)[:, :, 0] % params.ch_side
    check("peak column monotone in gx", np.all(np.diff(rows, axis=1) >= 0))

    # Check peak height against depth
    height = lib.max(axis=1).reshape(-1, params.doi_bins).astype(int)
    falling = np.mean(np.all(np.diff(height, axis=1) <= 0, axis=1))
    check("peak falls with depth", falling > 0.95, f"({falling:.3f} of grid points)")
    print(f"  took {elapsed:.2f} s", flush=True)

    # Build a masked library
    start = time.perf_counter()
    mask = np.zeros(params.n_ch, dtype=bool)
    mask[[0, 27]] = True
    masked = library.build_library(params, rng, mask=mask, n_events=8)
    sums = masked.astype(int).sum(axis=1)
    clipped = (masked == 255).any(axis=1)
    check("masked channels zero", np.all(masked[:, mask] == 0))
    check("masked sums near 512", np.all(np.abs(sums[~clipped] - 512) <= params.n_ch // 2 + 1),
          f"({sums[~clipped].min()}..{sums[~clipped].max()})")
    done(start)

    # Pack load words
    words = library.library_words(params, lib)
    check("library words", words.shape == (params.lib_depth, library.pattern_stride(params) // 8)
          and int(words[5, 1]) & 0xFF == lib[5, 8] and int(words[5, 0]) >> 56 == lib[5, 7])
    offsets = library.time_offsets(params, rng, spread=40)
    check("time offsets", offsets.dtype == np.int16 and np.abs(offsets).max() <= 40
          and np.all(library.time_offsets(params) == 0)
          and library.offset_words([-1, 3]) == [0xFFFF, 3])
    return lib


def test_correction(params, rng, lib):
    start = section("correction table")
    column = np.arange(params.n_ch) % params.ch_side
    row = np.arange(params.n_ch) // params.ch_side

    # Use integer sums, because a BLAS product may round a batch unlike a single row
    def cells(charges):
        weight = np.atleast_2d(charges).astype(np.int64)
        total = np.maximum(weight.sum(axis=1), 1) * 2 * params.ch_side
        cell_x = (64 * (weight * (2 * column + 1)).sum(axis=1)) // total
        cell_y = (64 * (weight * (2 * row + 1)).sum(axis=1)) // total
        return np.clip(cell_x, 0, 63), np.clip(cell_y, 0, 63)

    table = library.build_correction(params, cells, rng, batched=True, library=lib)
    gx = table & 0xFF
    gy = table >> 8
    check("entry range", table.dtype == np.uint16 and gx.max() < params.grid and gy.max() < params.grid)
    grid_x = gx.reshape(64, 64)
    check("gx monotone over cells", np.mean(np.diff(grid_x, axis=1) >= 0) > 0.97,
          f"({np.mean(np.diff(grid_x, axis=1) >= 0):.3f})")
    check("edge cells reach the rim", grid_x[:, 0].max() <= 3 and grid_x[:, 63].min() >= params.grid - 4,
          f"(cell 0 gives gx <= {grid_x[:, 0].max()}, cell 63 gives gx >= {grid_x[:, 63].min()})")
    print(f"  {len(np.unique(table))} distinct grid points in the table", flush=True)
    done(start)

    # Repeat with a per-event cell function
    start = time.perf_counter()
    seed = int(rng.integers(1 << 30))
    batched = library.build_correction(params, cells, np.random.default_rng(seed), n_events=1,
                                       batched=True, library=lib)
    single = library.build_correction(params, lambda row: tuple(int(v[0]) for v in cells(row)),
                                      np.random.default_rng(seed), n_events=1, library=lib)
    check("per-event cell_fn", np.array_equal(batched, single))
    done(start)


def test_knn(params, module, lib, rng):
    start = section("exhaustive kNN")
    events = light.simulate(params, module, rng, 2000, p_compton=0.0)
    mask = np.zeros(params.n_ch, dtype=bool)
    charges = ideal_calibration(module, events.charges, mask)
    query, valid = knn_exact.float_query(charges)
    check("queries valid", valid.all())
    results = {}
    for k in (1, 2, 4, 8, 16):
        begin = time.perf_counter()
        results[k] = knn_exact.knn(params, query, lib, k)
        elapsed = time.perf_counter() - begin
        error = np.hypot(results[k].x_mm - events.site1[:, 0], results[k].y_mm - events.site1[:, 1])
        print(f"  k={k:2d}: 2000 events {elapsed:.2f} s, 20000 estimated {10 * elapsed:.1f} s, "
              f"RMS error to truth {np.sqrt(np.mean(error ** 2)):.2f} mm", flush=True)
        check(f"k={k} under a minute for 20000", 10 * elapsed < 60)

    # Compare with brute force
    result = results[16]
    brute_ok = True
    for row in range(0, 2000, 40):
        full = ((query[row] - lib.astype(float)) ** 2).sum(axis=1)
        order = np.lexsort((np.arange(len(full)), full))[:16]
        brute_ok &= np.array_equal(order, result.index[row]) and np.allclose(full[order], result.distance[row])
    check("matches brute force", brute_ok)
    check("k=1 prefix of k=16", np.array_equal(results[1].index[:, 0], result.index[:, 0]))

    # Break exact ties
    tied = lib.copy()
    tied[100] = tied[7]
    tied[3000] = tied[7]
    tie_query = tied[7][None, :].astype(np.int64)
    tie = knn_exact.knn(params, tie_query, tied, 3)
    check("ties to lower index", list(tie.index[0]) == [7, 100, 3000] and np.all(tie.distance == 0))
    flat = np.zeros_like(lib)
    flat_result = knn_exact.knn(params, np.zeros((1, params.n_ch)), flat, 16)
    check("all tied", list(flat_result.index[0]) == list(range(16)))

    # Mask both sides
    mask[[3, 40]] = True
    masked_lib = lib.copy()
    masked_lib[:, mask] = 0
    masked_query, _ = knn_exact.float_query(charges, mask)
    check("masked query zero", np.all(masked_query[:, mask] == 0)
          and np.allclose(masked_query.sum(axis=1), 512))
    left = knn_exact.knn(params, masked_query, lib, 4, mask=mask)
    right = knn_exact.knn(params, masked_query, masked_lib, 4)
    check("mask on both sides", np.array_equal(left.index, right.index))

    # Check mean position and DOI
    index = result.index
    gx = (index // params.doi_bins) % params.grid
    check("mean position", np.allclose(result.x_mm, (gx.mean(axis=1) + 0.5) * 1.6)
          and np.allclose(result.doi, (index % params.doi_bins).mean(axis=1)))
    done(start)


def test_sweep(rng):
    start = section("parameter sweep")
    for ch_side, grid, doi_bins in ((6, 16, 1), (12, 48, 4), (7, 24, 3), (10, 40, 2)):
        params = light.Params(ch_side=ch_side, grid=grid, doi_bins=doi_bins)
        module = light.make_module(params, rng)
        events = light.simulate(params, module, rng, 500)
        lib = library.build_library(params, rng, n_events=4)
        charges = ideal_calibration(module, events.charges, np.zeros(params.n_ch, dtype=bool))
        query, _ = knn_exact.float_query(charges)
        result = knn_exact.knn(params, query, lib, 4)
        frame = readout.frame(events.charges[0], events.stamps[0], events.hits[0])
        ok = lib.shape == (grid * grid * doi_bins, ch_side * ch_side) and len(frame) == params.beats
        ok &= result.index.max() < params.lib_depth and result.gx.max() <= grid - 1
        check(f"CH_SIDE {ch_side} GRID {grid} DOI_BINS {doi_bins}", ok,
              f"(side {params.side:.1f} mm, {params.lib_depth} patterns)")
    done(start)


def main():
    overall = time.perf_counter()
    rng = np.random.default_rng(20261220)
    params = light.Params()
    module, _ = test_light(params, rng)
    test_frames(rng)
    lib = test_library(params, rng)
    test_correction(params, rng, lib)
    test_knn(params, module, lib, rng)
    test_sweep(rng)
    print(f"total {time.perf_counter() - overall:.1f} s", flush=True)
    print(f"light-model: {len(passes)} passed, {len(failures)} failed", flush=True)
    if failures:
        print(f"light-model: FAIL {', '.join(failures)}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
