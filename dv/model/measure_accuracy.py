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
import light
import thy_model as model

SAME_SET_TARGET = 0.99
RMS_TARGET_MM = 0.1
ARRAYS = ("params", "library", "mask", "calibrated", "kcode")
REFERENCES = (("float", "float query (target reference)"),
              ("clipped", "float query clipped at 255"),
              ("u8", "the block's own u8 query, window effect only"))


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


def block_figures(params, pitch, hardware, positions, exact, rows, k):
    same = np.mean([set(a) == set(b) for a, b in zip(hardware[rows, :k], exact[rows, :k])])
    point = exact[rows, :k] // params.doi_bins
    x_mm = ((point % params.grid).mean(axis=1) + 0.5) * pitch
    y_mm = ((point // params.grid).mean(axis=1) + 0.5) * pitch
    dx = positions[rows, 0] - x_mm
    dy = positions[rows, 1] - y_mm
    radial = rms(np.hypot(dx, dy))
    return {"same_set": float(same), "rms_x_mm": rms(dx), "rms_y_mm": rms(dy),
            "rms_mm": radial,
            "same_set_verdict": "MET" if same >= SAME_SET_TARGET else "MISSED",
            "position_verdict": "MET" if radial < RMS_TARGET_MM else "MISSED"}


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


def measure(folder, use_model):
    arrays = load_arrays(folder)
    ch_side, grid, win, doi_bins = (int(value) for value in arrays["params"])
    params = model.Params(ch_side, grid, win, doi_bins)
    geometry = light.Params(ch_side=ch_side, grid=grid, doi_bins=doi_bins)
    library = arrays["library"]
    mask = arrays["mask"].astype(bool)
    calibrated = arrays["calibrated"].astype(np.int64)
    kcodes = arrays["kcode"].astype(np.int64)
    source = "model expectation" if use_model else "testbench output"
    log(f"accuracy: {len(calibrated)} events, parameters {params.text()}, records from {source}")

    # Check that every record belongs to the saved event in the same place
    words = read_records(folder, use_model)
    monitor_kcodes, hardware = read_neighbors(folder, use_model)
    if not len(words) == len(hardware) == len(calibrated) == len(kcodes):
        raise InputError(f"{len(words)} records, {len(hardware)} monitor lines, "
                         f"{len(calibrated)} saved events")
    fields = [model.unpack_record(word) for word in words]
    energy = np.array([field["energy"] for field in fields])
    if not np.array_equal(energy, calibrated.sum(axis=1)):
        raise InputError("record energies do not match the saved calibrated charges")
    if not np.array_equal(monitor_kcodes, kcodes):
        raise InputError("monitor k codes do not match the saved blocks")
    if not np.array_equal([field["nearest"] for field in fields], hardware[:, 0]):
        raise InputError("record NEAREST differs from the first monitor entry")
    positions = np.array([[field["pos_x"], field["pos_y"]] for field in fields]) / 256.0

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
        block = {"block": number, "kcode": kcode, "k": k, "events": int(len(rows))}
        for reference in queries:
            block[reference] = block_figures(params, geometry.grid_pitch, hardware, positions,
                                             exact[reference], rows, k)
        blocks.append(block)
    for reference, title in REFERENCES:
        print_table(title, blocks, reference)
    return {"folder": os.path.abspath(folder), "source": source, "events": int(len(calibrated)),
            "same_set_target": SAME_SET_TARGET, "rms_target_mm": RMS_TARGET_MM,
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
