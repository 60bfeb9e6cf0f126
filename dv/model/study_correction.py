#!/usr/bin/env python3
"""Correction table study."""

import argparse
import json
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
import thy_model as model

KS = (1, 2, 4, 8, 16)


def log(text):
    print(text, flush=True)


def u8_queries(params, calibrated):
    energy = calibrated.sum(axis=1)
    shift, recip = model.reciprocal_array(energy, params.esum_w)
    return model.normalize(params, calibrated, shift[:, None], recip[:, None])


def smallest(distance, allowed, count):
    """Return the ``count`` smallest (distance, index) keys per row among ``allowed``."""
    depth = distance.shape[1]
    key = np.where(allowed, distance * depth + np.arange(depth), np.inf)
    part = np.argpartition(key, count - 1, axis=1)[:, :count]
    order = np.argsort(np.take_along_axis(key, part, axis=1), axis=1)
    return np.take_along_axis(part, order, axis=1)


def emulate(params, patterns, correction, calibrated, mask, chunk=2000):
    """Return (index, recentered) of the block's 16 kept entries, vectorized."""
    query = u8_queries(params, calibrated).astype(np.float64)
    cell_x, cell_y = model.centroid_cells(params, calibrated)
    entry = correction[cell_y * model.CELLS + cell_x].astype(np.int64)
    point_x = np.minimum(entry & 0x3F, params.grid - 1)
    point_y = np.minimum((entry >> 8) & 0x3F, params.grid - 1)
    top = params.grid - params.win
    origin_x = np.clip(point_x - params.half, 0, top)
    origin_y = np.clip(point_y - params.half, 0, top)

    # Prepare pattern coordinates and norms
    lib = patterns.astype(np.float64)
    lib[:, mask] = 0.0
    depth = len(lib)
    point = np.arange(depth) // params.doi_bins
    pattern_x = point % params.grid
    pattern_y = point // params.grid
    lib_norm = (lib * lib).sum(axis=1)
    index = np.empty((len(query), model.KEEP), dtype=np.int64)
    recentered = np.zeros(len(query), dtype=bool)

    for start in range(0, len(query), chunk):
        part = slice(start, start + chunk)
        rows = query[part]
        rows[:, mask] = 0.0
        distance = (rows * rows).sum(axis=1)[:, None] + lib_norm[None, :] - 2.0 * rows @ lib.T
        distance = np.rint(distance)

        # Search the first window
        ox = origin_x[part, None]
        oy = origin_y[part, None]
        first = (pattern_x >= ox) & (pattern_x < ox + params.win) \
            & (pattern_y >= oy) & (pattern_y < oy + params.win)
        nearest = smallest(distance, first, 1)[:, 0]

        # Re-center on a rim neighbor
        nx = pattern_x[nearest][:, None]
        ny = pattern_y[nearest][:, None]
        last = params.win - 1
        rim = (nx == ox) | (nx == ox + last) | (ny == oy) | (ny == oy + last)
        sx = np.where(rim, np.clip(nx - params.half, 0, top), ox)
        sy = np.where(rim, np.clip(ny - params.half, 0, top), oy)
        second = (pattern_x >= sx) & (pattern_x < sx + params.win) \
            & (pattern_y >= sy) & (pattern_y < sy + params.win)
        index[part] = smallest(distance, first | second, model.KEEP)
        recentered[part] = ((sx != ox) | (sy != oy))[:, 0]
    return index, recentered


def same_sets(left, right, k):
    return np.sort(left[:, :k], axis=1) == np.sort(right[:, :k], axis=1)


def figures(geometry, engine, reference, k):
    """Return (same-set flags, radial error mm) of ``engine`` against ``reference`` at ``k``."""
    same = same_sets(engine, reference, k).all(axis=1)
    pitch = geometry.grid_pitch
    means = []
    for table in (engine, reference):
        point = table[:, :k] // geometry.doi_bins
        means.append(np.stack([(point % geometry.grid).mean(axis=1),
                               (point // geometry.grid).mean(axis=1)], axis=1))

    # Round the engine position to Q8.8
    position = np.floor(((means[0] + 0.5) * pitch) * 256 + 0.5) / 256
    radial = np.hypot(*(position - (means[1] + 0.5) * pitch).T)
    return same, radial


def report(title, geometry, engine, references):
    log(f"\n{title}")
    log(f"{'k':>3} " + " ".join(f"{name + ' same':>12} {name + ' RMS':>10}" for name in references))
    for k in KS:
        cells = []
        for reference in references.values():
            same, radial = figures(geometry, engine, reference, k)
            cells.append(f"{100 * same.mean():>11.2f}% {np.sqrt(np.mean(radial ** 2)):>10.4f}")
        log(f"{k:>3} " + " ".join(cells))


def main():
    parser = argparse.ArgumentParser(description="Study correction tables on a saved accuracy run.")
    parser.add_argument("folder", help="folder written by the accuracy case")
    parser.add_argument("--check", help="saved correction table (.npy) to check the emulator with")
    parser.add_argument("--variant", action="append", default=[],
                        help="build_correction keywords, for example 'n_events=32,smooth=0'")
    args = parser.parse_args()
    start = time.perf_counter()

    # Load the saved events
    arrays = {name: np.load(os.path.join(args.folder, name + ".npy"))
              for name in ("params", "library", "mask", "calibrated", "kcode")}
    ch_side, grid, win, doi_bins = (int(value) for value in arrays["params"])
    params = model.Params(ch_side, grid, win, doi_bins)
    geometry = light.Params(ch_side=ch_side, grid=grid, doi_bins=doi_bins)
    mask = arrays["mask"].astype(bool)
    calibrated = arrays["calibrated"].astype(np.int64)
    log(f"study: {len(calibrated)} events from {args.folder}")

    # Check the emulator against the saved run
    saved = arrays["library"]
    with open(os.path.join(args.folder, "expect_neighbors.txt")) as handle:
        lines = [line.split() for line in handle if not line.startswith("#")]
    expected = np.array([[int(value) for value in fields[1::2]] for fields in lines])
    if args.check:
        correction = np.load(args.check)
        index, recentered = emulate(params, saved, correction, calibrated, mask)
        log(f"  emulator matches the model on "
            f"{100 * np.mean((index == expected).all(axis=1)):.2f}% of events")

    # Measure the quantization floor
    query, _ = knn_exact.float_query(calibrated, mask)
    own = u8_queries(params, calibrated)
    exact_float = knn_exact.knn(geometry, query, saved, model.KEEP, mask).index
    exact_u8 = knn_exact.knn(geometry, own, saved, model.KEEP, mask).index
    report("exhaustive u8 against exhaustive float (quantization floor)", geometry, exact_u8,
           {"float": exact_float})
    report("saved run", geometry, expected, {"float": exact_float, "u8": exact_u8})

    # Try each table variant on the saved library
    cell_fn = model.cell_function(params)
    for text in args.variant:
        options = {name.strip(): json.loads(value) for name, value in
                   (item.split("=") for item in text.split(","))}
        begin = time.perf_counter()
        correction = library.build_correction(geometry, cell_fn, np.random.default_rng(2),
                                              mask=mask, batched=True, library=saved, **options)
        built = time.perf_counter() - begin
        index, recentered = emulate(params, saved, correction, calibrated, mask)
        report(f"variant {text}: built in {built:.1f} s, {100 * recentered.mean():.1f}% "
               f"re-centered", geometry, index, {"float": exact_float, "u8": exact_u8})
    log(f"study: done in {time.perf_counter() - start:.1f} s")


if __name__ == "__main__":
    sys.exit(main())
