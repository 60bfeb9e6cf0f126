#!/usr/bin/env python3
"""Mutant runner"""

import argparse
import os
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
BUILD_ERROR = 3
CASES = Path("build/mutants/cases")


def test_command(test, rtl_dir, out):
    """Map a table test name to its command."""
    if test == "knn_unit":
        return ["bash", str(ROOT / "dv/unit/knn/run.sh"), "--rtl", str(rtl_dir), "--build", "default",
                "--scale", "1", "--build-dir", str(out / "knn")]
    if test.startswith("top:"):
        case = test[4:]
        return [
            sys.executable,
            str(ROOT / "dv/tb/run_tests.py"),
            "--build", str(out / "tb"),
            "--out", str(out / "tests"),
            str(CASES / case),
        ]
    raise SystemExit(f"mutants: unknown test {test}")


def run_one(row, out_root):
    """Apply one mutant to a copy of rtl/ and run its test."""
    ident, unit, kind, name, number, operator, old, new, test = row
    work = out_root / ident
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", work / "rtl")

    # Apply the one-line fault
    target = work / name
    lines = target.read_text().splitlines()
    index = int(number) - 1
    if index >= len(lines) or lines[index].strip() != old:
        return ident, "gone", 0.0
    lines[index] = lines[index].replace(old, new)
    target.write_text("\n".join(lines) + "\n")

    env = dict(os.environ, THY_RTL_DIR=str(work / "rtl"), THY_BUILD_TAG=ident)
    start = time.time()
    with open(work / "log.txt", "w") as log:
        result = subprocess.run(test_command(test, work / "rtl", work), cwd=ROOT, env=env, stdout=log, stderr=subprocess.STDOUT)
    elapsed = time.time() - start
    if result.returncode == 0:
        status = "survived"
    elif result.returncode == BUILD_ERROR:
        status = "build-error"
    else:
        status = "killed"
    return ident, status, elapsed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--out", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("JOBS", "4")))
    parser.add_argument("--only", nargs="*")
    args = parser.parse_args()

    rows = [line.split("\t") for line in Path(args.table).read_text().splitlines()[1:] if line.strip()]
    waived = {}
    waiver_file = Path(args.table).with_name("waivers.tsv")
    if waiver_file.exists():
        for line in waiver_file.read_text().splitlines()[1:]:
            if line.strip():
                ident, reason = line.split("\t", 1)
                waived[ident] = reason
    if args.only:
        rows = [row for row in rows if row[0] in args.only]
    out_root = Path(args.out).resolve()
    out_root.mkdir(parents=True, exist_ok=True)

    # Generate each top-level case once for every mutant that plays it
    global CASES
    CASES = out_root / "cases"
    for case in sorted({row[8][4:] for row in rows if row[8].startswith("top:")}):
        print(f"mutants: generating {case}", flush=True)
        subprocess.run([sys.executable, str(ROOT / "dv/model/gen_tests.py"), case, "--out", str(CASES / case)],
                       cwd=ROOT, check=True, stdout=subprocess.DEVNULL)
    print(f"mutants: {len(rows)} rows, {args.jobs} jobs", flush=True)

    failed = []
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for ident, status, elapsed in pool.map(lambda row: run_one(row, out_root), rows):
            print(f"mutants: {ident} {status} ({elapsed:.0f} s)", flush=True)
            if status == "killed":
                continue
            if status == "survived" and ident in waived:
                print(f"mutants: {ident} waived: {waived[ident]}", flush=True)
                continue
            failed.append((ident, status))

    if len(waived) > 2:
        failed.append(("waivers", f"{len(waived)} waived, at most 2 allowed"))
    for ident, status in failed:
        print(f"mutants: FAIL {ident} {status}")
    print("mutants: PASS" if not failed else "mutants: FAIL")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
