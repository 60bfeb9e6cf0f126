#!/usr/bin/env python3
"""Thyone-PET regression runner."""

import argparse
import re
import subprocess
import sys
import time
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
GENERATOR = REPO / "dv" / "model" / "gen_tests.py"
RUNNER = REPO / "dv" / "tb" / "run_tests.py"
BUILD_ERROR = 3

RESULT = re.compile(r"\[\d+/\d+\] (\S+): (PASS|FAIL)\b.*?(?:\(([\d.]+) s\))?$")
BUILT = re.compile(r"build \S+: (done in (\d+) s|up to date|FAILED)")


def read_list(path):
    """Return (case, parameter set) pairs in list order."""
    runs = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split("#", 1)[0].split()
        if not words:
            continue
        if len(words) != 2 or len(words[1].split(",")) != 4:
            sys.exit(f"{path}:{number}: expected a case and CH_SIDE,GRID,WIN,DOI_BINS")
        runs.append((words[0], words[1]))
    return runs


def generate(case, params, folder, cache):
    command = [sys.executable, str(GENERATOR), case, "--params", params, "--out", str(folder),
               "--cache", str(cache)]
    start = time.time()
    result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    (folder.parent / f"{case}.gen.log").write_text(result.stdout)
    if result.returncode != 0:
        for line in result.stdout.splitlines()[-6:]:
            print(f"    {line}")
    return result.returncode == 0, time.time() - start


def simulate(folders, build, flags):
    """Run the folders of one parameter set, return (results per case, build seconds, code)."""
    command = [sys.executable, str(RUNNER), *[str(f) for f in folders], "--build", str(build)]
    if flags:
        command += ["--flags", flags]
    results = {}
    built = 0.0
    process = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    for line in process.stdout:
        line = line.rstrip()
        print(f"  {line}", flush=True)
        match = RESULT.match(line)
        if match:
            results[match.group(1)] = (match.group(2) == "PASS", float(match.group(3) or 0))
        match = BUILT.match(line)
        if match and match.group(2):
            built = float(match.group(2))
    return results, built, process.wait()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", type=Path, default=REPO / "dv" / "tests" / "regression.txt")
    parser.add_argument("--out", type=Path, default=REPO / "build" / "regression",
                        help="folder for tests, builds and the library cache")
    parser.add_argument("--only", action="append", default=[], metavar="TEXT",
                        help="keep the runs whose case or parameter set contains TEXT")
    parser.add_argument("--flags", default="", help="extra Verilator flags, space separated")
    args = parser.parse_args()

    runs = read_list(args.list)
    if args.only:
        runs = [(case, params) for case, params in runs
                if any(text in case or text == params for text in args.only)]
    if not runs:
        sys.exit("no runs selected")
    out = args.out.resolve()
    sets = list(dict.fromkeys(params for _, params in runs))
    print(f"regression: {len(runs)} runs over {len(sets)} parameter sets", flush=True)

    start = time.time()
    rows = []
    totals = {}
    build_failed = False
    done = 0
    for params in sets:
        cases = [case for case, chosen in runs if chosen == params]
        print(f"\nparameters {params}: {len(cases)} cases", flush=True)

        # Generate every folder of this set
        folders = []
        generated = {}
        for case in cases:
            done += 1
            folder = out / "tests" / params / case
            passed, seconds = generate(case, params, folder, out / "cache")
            generated[case] = seconds
            print(f"[{done}/{len(runs)}] generate {case}: {'done' if passed else 'FAILED'} "
                  f"({seconds:.1f} s)", flush=True)
            if passed:
                folders.append(folder)

        # Build once and simulate every generated folder
        built = 0.0
        results = {}
        if folders:
            results, built, code = simulate(folders, out / "tb", args.flags)
            build_failed |= code == BUILD_ERROR
        simulated = {folder.name for folder in folders}
        for case in cases:
            passed, seconds = results.get(case, (False, 0.0))
            verdict = "PASS" if passed else "FAIL" if case in simulated else "FAIL (generation)"
            rows.append((params, case, generated[case], seconds, verdict))
        totals[params] = (built, sum(generated.values()),
                          sum(row[3] for row in rows if row[0] == params))

    # Summary per run and per parameter set
    print("\nparameters   case                     generate  simulate  result")
    for params, case, generation, simulation, verdict in rows:
        print(f"{params:<12} {case:<24} {generation:7.1f} s {simulation:7.1f} s  {verdict}")
    print("\nparameters   build  generate  simulate")
    for params, (built, generation, simulation) in totals.items():
        print(f"{params:<12} {built:4.0f} s {generation:7.1f} s {simulation:7.1f} s")
    failed = [row for row in rows if row[4] != "PASS"]
    print(f"\nregression: took {time.time() - start:.0f} s")
    print(f"regression: {len(rows) - len(failed)} passed, {len(failed)} failed", flush=True)
    for params, case, _, _, verdict in failed:
        print(f"  {verdict} {case} {params}")
    if build_failed:
        return BUILD_ERROR
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
