#!/usr/bin/env python3
# K-nearest selector unit test runner

import argparse
import subprocess
import sys
import time
from pathlib import Path

import knn_ref

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]


def sources(rtl, stub):
    files = [rtl / "thy_pkg.sv"] + sorted(rtl.glob("thy_*_if.sv"))
    if stub is not None:
        units = sorted(stub.glob("thy_knn*.sv"))
        if not units:
            raise SystemExit(f"run: no thy_knn*.sv in stub folder {stub}")
        return files + units + [HERE / "tb_knn.sv"]

    # The unit and its bound checker are both required
    units = sorted(rtl.glob("thy_knn*.sv"))
    checker = rtl / "chk" / "thy_knn_chk.sv"
    missing = [] if units else [rtl / "thy_knn.sv"]
    missing += [] if checker.exists() else [checker]
    if missing:
        raise SystemExit(f"run: FAIL, missing {' '.join(str(path) for path in missing)}")
    return files + units + [checker, HERE / "tb_knn.sv"]


def build(name, files, folder, defines, jobs):
    ch_side, grid, win, doi_bins = knn_ref.BUILDS[name]
    macros = {
        "THY_CH_SIDE": ch_side,
        "THY_GRID": grid,
        "THY_WIN": win,
        "THY_DOI_BINS": doi_bins,
    }
    command = [
        "verilator",
        "--binary",
        "--timing",
        "--assert",
        "-j",
        str(jobs),
        "-Wno-fatal",
        "-Wno-lint",
        "-Wno-style",
        "--x-assign",
        "unique",
        "--x-initial",
        "unique",
        "--top-module",
        "tb_knn",
        "--Mdir",
        str(folder / "obj"),
        "-o",
        "tb_knn",
    ]
    command += [f"-D{key}={value}" for key, value in macros.items()]
    command += [f"-D{define}" for define in defines]
    command += [str(f) for f in files]
    (folder / "obj").mkdir(parents=True, exist_ok=True)
    print(f"run: {name} verilating {len(files)} files", flush=True)
    started = time.time()
    done = subprocess.run(command, capture_output=True, text=True)
    if done.returncode != 0:
        print((done.stdout + done.stderr)[:4000])
        return None
    print(f"run: {name} built in {time.time() - started:.0f} s", flush=True)
    return folder / "obj" / "tb_knn"


def run_case(binary, folder, case, seed):
    command = [
        str(binary),
        f"+case={case}",
        f"+seed={seed}",
        f"+stim={folder / (case + '.stim')}",
        f"+dec={folder / (case + '.dec')}",
        f"+res={folder / (case + '.res')}",
        "+verilator+rand+reset+2",
        f"+verilator+seed+{seed}",
    ]
    passed = False
    with subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True) as sim:
        for line in sim.stdout:
            line = line.rstrip()
            if line.startswith("- "):
                continue
            print(f"  {line}", flush=True)
            passed |= line.endswith(f"{case} PASS")
        code = sim.wait()
    return passed and code == 0


def main():
    parser = argparse.ArgumentParser(description="Build and run the thy_knn unit testbench")
    parser.add_argument("--build", action="append", choices=sorted(knn_ref.BUILDS))
    parser.add_argument("--case", action="append", choices=sorted(knn_ref.CASES))
    parser.add_argument("--scale", type=int, default=4, help="event count in quarters of the full case")
    parser.add_argument("--build-dir", type=Path, default=REPO / "build" / "knn_unit")
    parser.add_argument("--rtl", type=Path, default=REPO / "rtl")
    parser.add_argument("--stub", type=Path, help="folder with a stand-in thy_knn*.sv, no checker")
    parser.add_argument("--define", action="append", default=[], help="extra macro for the unit")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    files = sources(args.rtl.resolve(), args.stub.resolve() if args.stub else None)
    builds = args.build or list(knn_ref.BUILDS)
    cases = args.case or list(knn_ref.CASES)
    outcome = []

    for name in builds:
        folder = args.build_dir.resolve() / name
        params = knn_ref.Params(*knn_ref.BUILDS[name])
        print(f"run: {name} {params.describe()}", flush=True)
        binary = build(name, files, folder, args.define, args.jobs)
        if binary is None:
            outcome.append((name, "build", False))
            continue

        # Generate and play every case
        for case in cases:
            seed, total, stats = knn_ref.build_case(params, case, folder / "cases", args.scale)
            counts = sorted(item for item in stats.items() if not item[0].startswith("kcode"))
            covered = ", ".join(f"{key} {value}" for key, value in counts)
            print(f"run: {name} {case} seed {seed}, {total} cycles, {covered}", flush=True)
            started = time.time()
            passed = run_case(binary, folder / "cases", case, seed)
            verdict = "PASS" if passed else "FAIL"
            print(f"run: {name} {case} {verdict} in {time.time() - started:.1f} s", flush=True)
            outcome.append((name, case, passed))

    # Summary
    failed = [f"{name}/{case}" for name, case, passed in outcome if not passed]
    print(f"knn-unit: {len(outcome) - len(failed)} passed, {len(failed)} failed", flush=True)
    if failed:
        print(f"run: FAIL {' '.join(failed)}", flush=True)
        # A build failure is told apart, because a mutant that does not build is no kill
        if any(case == "build" for _, case, passed in outcome if not passed):
            return 3
        return 1
    print("run: PASS", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
