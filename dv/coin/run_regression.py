#!/usr/bin/env python3
"""Regression runner of the coincidence processor and the histogrammer."""

import argparse
import concurrent.futures
import re
import subprocess
import sys
import time
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
BLOCK_BUILDS = {"coin": ("default", "small", "odd", "large", "layout"),
                "hist": ("default", "small", "wide", "odd")}
BUILD_ERROR = 3


def select_block(block):
    """Point the runner at the generator, testbench and lists of one block."""
    global BLOCK, GENERATOR, RUNNER, LIST, KNOWN, BUILDS
    BLOCK = block
    GENERATOR = REPO / "dv" / block / "model" / "gen_tests.py"
    RUNNER = REPO / "dv" / block / "tb" / "run_tests.py"
    LIST = REPO / "dv" / block / "regression.txt"
    KNOWN = REPO / "dv" / block / "known_failures.txt"
    BUILDS = BLOCK_BUILDS[block]


select_block("coin")

RESULT = re.compile(r"^\[\d+/\d+\] (\S+): (PASS|FAIL)\b")
SECONDS = re.compile(r"(?:cycles in|stopped after) ([\d.]+) s")
BUILT = re.compile(r"^build \S+: (?:done in (\d+) s|up to date|FAILED)")


def read_list(path):
    """Return (case, build) pairs in list order."""
    runs = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split("#", 1)[0].split()
        if not words:
            continue
        if len(words) != 2 or words[1] not in BUILDS:
            sys.exit(f"{path}:{number}: expected a case and one of the builds {', '.join(BUILDS)}")
        runs.append((words[0], words[1]))
    return runs


def read_known(path):
    """Return the reason of every listed failing run, keyed by (case, build)."""
    known = {}
    if not path.exists():
        return known
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split("#", 1)[0].split(None, 2)
        if not words:
            continue
        if len(words) != 3 or words[1] not in BUILDS:
            sys.exit(f"{path}:{number}: expected a case, a build and the reason")
        known[(words[0], words[1])] = words[2]
    return known


def generate(case, build, folder):
    """Write one test folder, return (done, seconds)."""
    start = time.time()
    log = folder.parent / f"{case}.gen.log"
    folder.parent.mkdir(parents=True, exist_ok=True)
    if not GENERATOR.exists():
        log.write_text(f"{GENERATOR} does not exist\n")
        print(f"    {case}: {GENERATOR.relative_to(REPO)} does not exist", flush=True)
        return False, 0.0
    command = [sys.executable, str(GENERATOR), case, "--build", build, "--out", str(folder)]
    result = subprocess.run(command, cwd=REPO, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            text=True, errors="replace")
    log.write_text(result.stdout)
    done = result.returncode == 0 and (folder / "test.cfg").exists()
    if not done:
        for line in result.stdout.splitlines()[-6:]:
            print(f"    {case}: {line}", flush=True)
    return done, time.time() - start


def simulate(folders, build, out, jobs, flags):
    """Run the folders of one build, return (results per case, build seconds, exit code)."""
    command = [sys.executable, str(RUNNER), *[str(f) for f in folders], "--defs", build,
               "--build", str(out / "tb"), "--jobs", str(jobs)]
    if flags:
        command += ["--flags", flags]
    results = {}
    built = 0.0
    process = subprocess.Popen(command, cwd=REPO, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, errors="replace")
    for line in process.stdout:
        line = line.rstrip()
        print(f"  {line}", flush=True)
        match = RESULT.match(line)
        if match:
            seconds = SECONDS.search(line)
            results[match.group(1)] = (match.group(2) == "PASS",
                                       float(seconds.group(1)) if seconds else 0.0)
        match = BUILT.match(line)
        if match and match.group(1):
            built = float(match.group(1))
    return results, built, process.wait()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--block", choices=sorted(BLOCK_BUILDS), default="coin",
                        help="coincidence processor or histogrammer (default coin)")
    parser.add_argument("--list", type=Path, help="CASE BUILD lines")
    parser.add_argument("--out", type=Path, help="folder for the test folders and the builds")
    parser.add_argument("--jobs", type=int, default=1, help="generations and simulations at once")
    parser.add_argument("--only", action="append", default=[], metavar="TEXT",
                        help="keep the runs whose case contains TEXT or whose build is TEXT")
    parser.add_argument("--flags", default="", help="extra Verilator flags, space separated")
    args = parser.parse_args()
    select_block(args.block)
    args.list = args.list or LIST
    args.out = args.out or REPO / "build" / f"{BLOCK}_regression"

    if not args.list.exists():
        sys.exit(f"{args.list} does not exist")
    runs = read_list(args.list)
    known = read_known(KNOWN)
    if args.only:
        runs = [(case, build) for case, build in runs
                if any(text in case or text == build for text in args.only)]
    if not runs:
        sys.exit("no runs selected")
    out = args.out.resolve()
    builds = list(dict.fromkeys(build for _, build in runs))
    print(f"regression: {len(runs)} runs over {len(builds)} builds", flush=True)

    start = time.time()
    rows = []
    totals = {}
    build_failed = False
    done = 0
    for build in builds:
        cases = list(dict.fromkeys(case for case, chosen in runs if chosen == build))
        print(f"\nbuild {build}: {len(cases)} cases", flush=True)

        # Generate every folder of this build
        generated = {}
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
            futures = {pool.submit(generate, case, build, out / "tests" / build / case): case
                       for case in cases}
            for future in concurrent.futures.as_completed(futures):
                case = futures[future]
                generated[case] = future.result()
                done += 1
                passed, seconds = generated[case]
                print(f"[{done}/{len(runs)}] generate {case} {build}: "
                      f"{'done' if passed else 'FAILED'} ({seconds:.1f} s)", flush=True)
        folders = [out / "tests" / build / case for case in cases if generated[case][0]]

        # Build once and simulate every generated folder
        built = 0.0
        results = {}
        if folders:
            results, built, code = simulate(folders, build, out, args.jobs, args.flags)
            build_failed |= code == BUILD_ERROR
        for case in cases:
            passed, seconds = results.get(case, (False, 0.0))
            if not generated[case][0]:
                verdict = "FAIL (generation)"
            elif case not in results:
                verdict = "FAIL (no result)"
            else:
                verdict = "PASS" if passed else "FAIL"
            rows.append((build, case, generated[case][1], seconds, verdict))
        totals[build] = (built, sum(row[2] for row in rows if row[0] == build),
                         sum(row[3] for row in rows if row[0] == build))

    # Summary per run and per build
    print("\nbuild    case                           generate  simulate  result")
    for build, case, generation, simulation, verdict in rows:
        print(f"{build:<8} {case:<30} {generation:7.1f} s {simulation:7.1f} s  {verdict}")
    print("\nbuild    verilate  generate  simulate")
    for build, (built, generation, simulation) in totals.items():
        print(f"{build:<8} {built:6.0f} s {generation:7.1f} s {simulation:7.1f} s")
    failed = [row for row in rows if row[4] != "PASS" and (row[1], row[0]) not in known]
    listed = [row for row in rows if row[4] != "PASS" and (row[1], row[0]) in known]
    print(f"\n{BLOCK}-regression: took {time.time() - start:.0f} s, {len(listed)} of the failed "
          f"runs listed as known failures")
    print(f"{BLOCK}-regression: {len(rows) - len(failed) - len(listed)} passed, "
          f"{len(failed) + len(listed)} failed", flush=True)
    for build, case, _, _, verdict in listed:
        print(f"  known {verdict} {case} {build}: {known[(case, build)]}")
    for build, case, _, _, verdict in failed:
        print(f"  {verdict} {case} {build}")
    if build_failed:
        return BUILD_ERROR
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
