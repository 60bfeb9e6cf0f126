#!/usr/bin/env python3
"""Thyone-PET positioning accuracy."""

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
import library as pattern_library
import light
import thy_model as model

SAME_SET_TARGET = 0.99
RMS_TARGET_MM = 0.1
ARRAYS = ("params", "library", "mask", "calibrated", "kcode", "site", "compton")
REFERENCES = (("float", "float query (target reference)"),
              ("clipped", "float query clipped at 255"),
              ("u8", "the block's own u8 query, window effect only"))
CLASSES = (("all", "all"), ("single", "single-site"), ("compton", "Compton"))
RECORD_PITCH_MM = 26214 / 16384
DOI_LSB = 16


class InputError(Exception):
    """The folder lacks something the measurement needs."""


def log(text):
    print(text, flush=True)


def data_lines(path):
    if not os.path.exists(path):
        raise InputError(f"{path} not found")
    with open(path) as handle:
        return [line.split() for line in handle if line.strip() and not line.startswith("#")]


def read_records(folder, use_model):
    """Return the record words in output order."""
    if use_model:
        return [int(fields[0], 16) for fields in data_lines(os.path.join(folder, "expect.txt"))]

    # The testbench writes the cycle in decimal and the record as 32 hex digits
    words = []
    for fields in data_lines(os.path.join(folder, "records.txt")):
        if len(fields) != 2 or len(fields[1]) != 32:
            raise InputError(f"records.txt: unexpected line {' '.join(fields)}")
        words.append(int(fields[1], 16))
    return words


def read_neighbors(folder, use_model):
    """Return (kcode, index) with index (n, 16) from the selector monitor lines."""
    name = "expect_neighbors.txt" if use_model else "neighbors.txt"
    rows = data_lines(os.path.join(folder, name))
    if any(len(fields) != 1 + 2 * model.KEEP for fields in rows):
        raise InputError(f"{name}: a line does not hold {model.KEEP} entries")
    values = np.array(rows, dtype=np.int64).reshape(len(rows), 1 + 2 * model.KEEP)
    return values[:, 0], values[:, 1::2]


def load_arrays(folder):
    arrays = {}
    for name in ARRAYS:
        path = os.path.join(folder, name + ".npy")
        if not os.path.exists(path):
            raise InputError(f"{path} not found, generate the folder with the accuracy case")
        arrays[name] = np.load(path)
    return arrays


def rms(values):
    return float(np.sqrt(np.mean(np.square(values))))


def finite(figures, what):
    """Return ``figures`` after checking that every number in it could be computed."""
    for name, value in figures.items():
        if value is not None and not np.isfinite(value):
            raise InputError(f"{what}: {name} cannot be computed")
    return figures


def neighbor_position(geometry, index):
    """Return (x, y, depth) in mm of the mean grid point and DOI bin of each row of ``index``."""
    gx, gy, doi = pattern_library.pattern_coordinates(geometry, index)
    return ((gx.mean(axis=1) + 0.5) * geometry.grid_pitch,
            (gy.mean(axis=1) + 0.5) * geometry.grid_pitch,
            (doi.mean(axis=1) + 0.5) * geometry.doi_thickness)


def check_frame(geometry, site):
    """Check that records, neighbors and the truth share the light model's frame."""
    if abs(geometry.grid_pitch - RECORD_PITCH_MM) > 1e-3:
        raise InputError(f"the light model's grid pitch {geometry.grid_pitch} mm is not the "
                         f"record's {RECORD_PITCH_MM:.5f} mm")

    # Compare the position rule with the light model's voxel centres
    corner, size = pattern_library.voxel_bounds(geometry)
    index = np.arange(geometry.lib_depth)[:, None]
    rule = np.stack(neighbor_position(geometry, index), axis=1)
    if not np.allclose(corner + 0.5 * size, rule):
        raise InputError("the position rule does not give the light model's voxel centres")

    # Check that every first site lies in the crystal the library covers
    top = corner.max(axis=0) + size
    if not np.all((site >= 0.0) & (site <= top)):
        raise InputError("a first interaction point lies outside the library's crystal")
    log(f"  frame: crystal {top[0]:.1f} x {top[1]:.1f} x {top[2]:.1f} mm from the corner of "
        f"channel 0, depth above the sensor face, voxel centres match the position rule")


def set_figures(hardware, positions, exact_index, exact_position, rows, k, what):
    if not len(rows):
        raise InputError(f"{what}: no events")
    same = np.mean([set(a) == set(b) for a, b in zip(hardware[rows, :k], exact_index[rows, :k])])
    dx = positions[rows, 0] - exact_position[rows, 0]
    dy = positions[rows, 1] - exact_position[rows, 1]
    return finite({"same_set": float(same), "rms_x_mm": rms(dx), "rms_y_mm": rms(dy),
                   "rms_mm": rms(np.hypot(dx, dy))}, what)


def block_figures(hardware, positions, exact_index, exact_position, rows, k, what):
    figures = set_figures(hardware, positions, exact_index, exact_position, rows, k, what)
    figures["same_set_verdict"] = "MET" if figures["same_set"] >= SAME_SET_TARGET else "MISSED"
    figures["position_verdict"] = "MET" if figures["rms_mm"] < RMS_TARGET_MM else "MISSED"
    return figures


def truth_figures(estimate, site, rows, use_depth, what):
    """Return the RMS distances of ``estimate`` (x, y, depth) from the first sites."""
    if not len(rows):
        raise InputError(f"{what}: no events")
    difference = estimate[rows] - site[rows]
    return finite({"rms_x_mm": rms(difference[:, 0]), "rms_y_mm": rms(difference[:, 1]),
                   "rms_xy_mm": rms(np.hypot(difference[:, 0], difference[:, 1])),
                   "rms_3d_mm": rms(np.linalg.norm(difference, axis=1)) if use_depth else None},
                  what)


def print_table(title, blocks, reference):
    log(f"\nReference: {title}")
    log(f"{'block':>5} {'k':>3} {'events':>7} {'same set':>9} {'verdict':>7} "
        f"{'RMS x mm':>9} {'RMS y mm':>9} {'RMS mm':>8} {'verdict':>7}")
    for block in blocks:
        figures = block[reference]
        log(f"{block['block']:>5} {block['k']:>3} {block['events']:>7} "
            f"{100 * figures['same_set']:>8.2f}% {figures['same_set_verdict']:>7} "
            f"{figures['rms_x_mm']:>9.4f} {figures['rms_y_mm']:>9.4f} "
            f"{figures['rms_mm']:>8.4f} {figures['position_verdict']:>7}")


def print_class_table(blocks):
    log("\nBy event class, float query (target reference)")
    log(f"{'block':>5} {'k':>3} {'class':>11} {'events':>7} {'same set':>9} "
        f"{'RMS x mm':>9} {'RMS y mm':>9} {'RMS mm':>8}")
    for block in blocks:
        for name, title in CLASSES[1:]:
            events = block["classes"][name]["events"]
            figures = block["classes"][name]["float"]
            log(f"{block['block']:>5} {block['k']:>3} {title:>11} {events:>7} "
                f"{100 * figures['same_set']:>8.2f}% {figures['rms_x_mm']:>9.4f} "
                f"{figures['rms_y_mm']:>9.4f} {figures['rms_mm']:>8.4f}")


def print_truth_table(blocks):
    def distance(value):
        return f"{'-':>8}" if value is None else f"{value:>8.3f}"

    log("\nRMS distance in mm from the true first interaction point")
    log(f"{'':>29} {'block records':>17} {'float-query kNN':>17} {'u8-query kNN':>17}")
    log(f"{'block':>5} {'k':>3} {'class':>11} {'events':>7}" + 3 * f" {'xy':>8} {'3-D':>8}")
    for block in blocks:
        for name, title in CLASSES:
            truth = block["truth"][name]
            line = f"{block['block']:>5} {block['k']:>3} {title:>11} {truth['events']:>7}"
            for source in ("records", "float", "u8"):
                figures = truth[source]
                line += f" {distance(figures['rms_xy_mm'])} {distance(figures['rms_3d_mm'])}"
            log(line)


def measure(folder, use_model):
    arrays = load_arrays(folder)
    ch_side, grid, win, doi_bins = (int(value) for value in arrays["params"])
    params = model.Params(ch_side, grid, win, doi_bins)
    geometry = light.Params(ch_side=ch_side, grid=grid, doi_bins=doi_bins)
    library = arrays["library"]
    mask = arrays["mask"].astype(bool)
    calibrated = arrays["calibrated"].astype(np.int64)
    kcodes = arrays["kcode"].astype(np.int64)
    site = arrays["site"].astype(np.float64)
    compton = arrays["compton"].astype(bool)
    source = "model expectation" if use_model else "testbench output"
    log(f"accuracy: {len(calibrated)} events, parameters {params.text()}, records from {source}")

    # Check that every record belongs to the saved event in the same place
    words = read_records(folder, use_model)
    monitor_kcodes, hardware = read_neighbors(folder, use_model)
    if not len(words) == len(hardware) == len(calibrated) == len(kcodes) == len(site) \
            == len(compton):
        raise InputError(f"{len(words)} records, {len(hardware)} monitor lines, "
                         f"{len(calibrated)} saved events, {len(site)} first sites, "
                         f"{len(compton)} Compton flags")
    if site.shape[1:] != (3,):
        raise InputError(f"first sites have shape {site.shape}, not (events, 3)")
    fields = [model.unpack_record(word) for word in words]
    energy = np.array([field["energy"] for field in fields])
    if not np.array_equal(energy, calibrated.sum(axis=1)):
        raise InputError("record energies do not match the saved calibrated charges")
    if not np.array_equal(monitor_kcodes, kcodes):
        raise InputError("monitor k codes do not match the saved blocks")
    if not np.array_equal([field["nearest"] for field in fields], hardware[:, 0]):
        raise InputError("record NEAREST differs from the first monitor entry")
    positions = np.array([[field["pos_x"], field["pos_y"]] for field in fields]) / 256.0

    # Take the record's DOI as a depth only when the library has more than one bin
    use_depth = doi_bins > 1
    depth = (np.array([field["doi"] for field in fields]) / DOI_LSB + 0.5) * geometry.doi_thickness
    records = np.column_stack([positions, depth])
    check_frame(geometry, site)
    log(f"  {int(compton.sum())} Compton and {int((~compton).sum())} single-site events"
        + ("" if use_depth else ", no depth with one DOI bin"))
    offset = records[~compton].mean(axis=0) - site[~compton].mean(axis=0)
    offset = dict(zip(("x", "y", "depth") if use_depth else ("x", "y"), offset.tolist()))
    log("  mean offset of single-site records from their first site: "
        + ", ".join(f"{axis} {value:+.3f}" for axis, value in offset.items()) + " mm")

    # Search the whole library for every reference query
    query, valid = knn_exact.float_query(calibrated, mask)
    if not valid.all():
        raise InputError("an event has no energy on unmasked channels")
    energy_sum = calibrated.sum(axis=1)
    shift, recip = model.reciprocal_array(energy_sum, params.esum_w)
    own = model.normalize(params, calibrated, shift[:, None], recip[:, None])
    queries = {"float": query, "clipped": np.minimum(query, 255.0), "u8": own}
    log(f"  {100 * np.mean((query > 255.0).any(axis=1)):.2f}% of events have a float query "
        f"byte above 255, {100 * np.mean((library == 255).any(axis=1)):.2f}% of library "
        f"patterns hold a byte of 255")
    exact = {}
    for reference, values in queries.items():
        start = time.perf_counter()
        exact[reference] = knn_exact.knn(geometry, values, library, model.KEEP, mask).index
        log(f"  exhaustive kNN, {reference} query: {time.perf_counter() - start:.1f} s")

    # Compare block by block
    blocks = []
    for number, kcode in enumerate(dict.fromkeys(kcodes.tolist())):
        rows = np.flatnonzero(kcodes == kcode)
        k = model.k_of(kcode)
        block = {"block": number, "kcode": kcode, "k": k, "events": int(len(rows)),
                 "classes": {}, "truth": {}}
        estimates = {"records": records}
        for reference in queries:
            estimate = np.column_stack(neighbor_position(geometry, exact[reference][:, :k]))
            estimates[reference] = estimate
            block[reference] = block_figures(hardware, positions, exact[reference], estimate,
                                             rows, k, f"k={k} {reference}")

        # Split by event class and measure against the truth
        for name, _ in CLASSES:
            part = rows if name == "all" else rows[compton[rows] == (name == "compton")]
            what = f"k={k} {name}"
            if name != "all":
                block["classes"][name] = {"events": int(len(part))}
                for reference in queries:
                    block["classes"][name][reference] = set_figures(
                        hardware, positions, exact[reference], estimates[reference], part, k,
                        f"{what} {reference}")
            block["truth"][name] = {"events": int(len(part))}
            for source, estimate in estimates.items():
                block["truth"][name][source] = truth_figures(estimate, site, part, use_depth,
                                                             f"{what} {source} truth")
        blocks.append(block)
        log(f"  block {number}, k={k}: measured")
    for reference, title in REFERENCES:
        print_table(title, blocks, reference)
    print_class_table(blocks)
    print_truth_table(blocks)
    return {"folder": os.path.abspath(folder), "source": source, "events": int(len(calibrated)),
            "same_set_target": SAME_SET_TARGET, "rms_target_mm": RMS_TARGET_MM,
            "single_site_offset_mm": finite(offset, "single-site offset"),
            "blocks": blocks}


def main():
    parser = argparse.ArgumentParser(description="Measure Thyone-PET positioning against an "
                                                 "exhaustive kNN.")
    parser.add_argument("folder", help="test folder written by the accuracy case and run")
    parser.add_argument("--model", action="store_true",
                        help="use the model's expected records instead of the testbench output")
    parser.add_argument("--out", help="results file (default FOLDER/accuracy_results.json)")
    args = parser.parse_args()
    start = time.perf_counter()
    try:
        results = measure(args.folder, args.model)
    except InputError as error:
        log(f"accuracy: cannot measure, {error}")
        return 1

    # Write the results and the summary
    out = args.out or os.path.join(args.folder, "accuracy_results.json")
    with open(out, "w") as handle:
        json.dump(results, handle, indent=1)
    missed = [f"k={block['k']}" for block in results["blocks"]
              if "MISSED" in (block["float"]["same_set_verdict"],
                              block["float"]["position_verdict"])]
    log(f"\naccuracy: targets missed at {', '.join(missed)}" if missed
        else "\naccuracy: every target met")
    log(f"accuracy: wrote {out} in {time.perf_counter() - start:.1f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
