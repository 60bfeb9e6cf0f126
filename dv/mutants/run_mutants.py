#!/usr/bin/env python3
"""Mutant runner"""

import argparse
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
BUILD_ERROR = 3
TIMEOUT = 124
DEFAULT_PARAMS = "8,32,7,4"
TEST_NAME = re.compile(r"^top:(\w+)(?:@(\d+,\d+,\d+,\d+))?(?:\*(\d+))?$")
COIN_NAME = re.compile(r"^coin:(\w+)@(default|small|odd|large)$")
HIST_NAME = re.compile(r"^hist:(\w+)@(default|small|wide|odd)$")
HIST_UNIT_NAME = re.compile(r"^hist_(axi|rmw)_unit(?:@(default|small|small32|wide|odd))?$")


def parse_test(test):
    """Return (case, parameter set, seed count) of a top-level test name."""
    match = TEST_NAME.match(test)
    if not match:
        raise SystemExit(f"mutants: unknown test {test}")
    case, params, seeds = match.groups()
    return case, params or DEFAULT_PARAMS, int(seeds) if seeds else 0


def parse_coin(test):
    """Return (case, build) of a coincidence processor test name."""
    match = COIN_NAME.match(test)
    if not match:
        raise SystemExit(f"mutants: unknown test {test}")
    return match.groups()


def parse_hist(test):
    """Return (case, build) of a histogrammer test name."""
    match = HIST_NAME.match(test)
    if not match:
        raise SystemExit(f"mutants: unknown test {test}")
    return match.groups()


def case_folder(test, cases):
    if test.startswith("coin:"):
        case, build = parse_coin(test)
        return cases / "coin" / f"{case}.{build}"
    if test.startswith("hist:"):
        case, build = parse_hist(test)
        return cases / "hist" / f"{case}.{build}"
    case, params, _ = parse_test(test)
    return cases / (case if params == DEFAULT_PARAMS else f"{case}.{params.replace(',', '_')}")


def read_rows(path, columns):
    """Return the rows of a tab-separated file after its header line."""
    if not path.exists():
        return []
    rows = []
    for number, line in enumerate(path.read_text().splitlines()[1:], 2):
        if not line.strip():
            continue
        fields = line.split("\t", columns - 1)
        if len(fields) != columns:
            raise SystemExit(f"{path}:{number}: expected {columns} tab-separated fields")
        rows.append(fields)
    return rows


def sibling_tables(table):
    """Return every planted-fault table in the folder of ``table``, which share one id space."""
    return sorted(set(table.parent.glob("*mutants.tsv")) | {table})


def locate(path, number, old):
    """Return (line number or None, lines holding ``old``) for a row's fault.

    The drawn line wins when it still holds the text. Otherwise the text must occur
    on exactly one line of the file, because two copies leave the fault ambiguous.
    """
    if not path.is_file():
        return None, 0
    lines = [line.strip() for line in path.read_text().splitlines()]
    matches = [index for index, line in enumerate(lines, 1) if line == old]
    if number in matches:
        return number, len(matches)
    return (matches[0] if len(matches) == 1 else None), len(matches)


def run_logged(command, env, log):
    """Run ``command`` into ``log`` and return its exit code, or TIMEOUT when a simulation timed out."""
    result = subprocess.run(command, cwd=ROOT, env=env, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            text=True)
    log.write(result.stdout)
    log.flush()

    # Treat a wall-clock time-out as no kill, because it says nothing about the fault
    if result.returncode != 0 and "timed out after" in result.stdout:
        return TIMEOUT
    return result.returncode


def run_test(test, rtl_dir, out, cases, log):
    """Run a table test against ``rtl_dir`` and return its exit code."""
    env = dict(os.environ, THY_RTL_DIR=str(rtl_dir), THY_BUILD_TAG=out.parent.name + "_" + out.name)
    if test == "knn_unit":
        command = ["bash", str(ROOT / "dv/unit/knn/run.sh"), "--rtl", str(rtl_dir), "--build", "default",
                   "--scale", "1", "--build-dir", str(out / "knn")]
        return run_logged(command, env, log)

    # Run a histogrammer unit testbench at one build, small unless the name gives one
    unit = HIST_UNIT_NAME.match(test)
    if unit:
        block, build = unit.groups()
        command = ["bash", str(ROOT / f"dv/hist/unit/{block}/run.sh"), "--rtl", str(rtl_dir / "hist"),
                   "--build", build or "small", "--build-dir", str(out / f"hist_{block}")]
        log.write(f"mutants: {test}\n")
        log.flush()
        return run_logged(command, env, log)

    # Play a coincidence processor or histogrammer case at its build
    if test.startswith(("coin:", "hist:")):
        block = test.split(":", 1)[0]
        _, build = parse_coin(test) if block == "coin" else parse_hist(test)
        command = [sys.executable, str(ROOT / f"dv/{block}/tb/run_tests.py"), "--defs", build, "--quick",
                   "--build", str(out / f"{block}_tb"), "--out", str(out / f"{block}_tests"),
                   str(case_folder(test, cases))]
        log.write(f"mutants: {test}\n")
        log.flush()
        return run_logged(command, env, log)

    # Play a top-level case once, or over seeds 1 to N when the name ends in *N
    _, _, seeds = parse_test(test)
    command = [sys.executable, str(ROOT / "dv/tb/run_tests.py"), "--build", str(out / "tb"),
               "--out", str(out / "tests"), str(case_folder(test, cases))]
    code = 0
    for seed in range(1, seeds + 1) if seeds else [None]:
        extra = ["--seed", str(seed)] if seed else []
        log.write(f"mutants: {test} seed {seed or 'from the name'}\n")
        log.flush()
        result = run_logged(command + extra, env, log)
        if result in (BUILD_ERROR, TIMEOUT):
            return result
        code = code or result
    return code


def verdict(code):
    return {0: "passed", BUILD_ERROR: "build-error", TIMEOUT: "timeout"}.get(code, "failed")


def run_one(row, number, out_root, catchers, proofs):
    """Judge one mutant, then keep only its log, because 60 builds fill a small disk."""
    ident = row[0]
    work = out_root / ident
    try:
        return judge_one(row, number, out_root, catchers, proofs)
    except OSError as error:
        return ident, "error", str(error), 0.0
    finally:
        if work.is_dir():
            for entry in work.iterdir():
                if entry.is_dir():
                    shutil.rmtree(entry, ignore_errors=True)
                elif entry.name != "log.txt":
                    entry.unlink()


def judge_one(row, number, out_root, catchers, proofs):
    """Apply one mutant at ``number`` to a copy of rtl/, run its test, then its catcher or proof."""
    ident, unit, kind, name, _, operator, old, new, test = row
    work = out_root / ident
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    cases = out_root / "cases"

    # Apply the one-line fault, checking the copy still carries the located text
    target = work / name
    lines = target.read_text().splitlines()
    index = number - 1
    if index >= len(lines) or lines[index].strip() != old:
        return ident, "gone", "", 0.0
    lines[index] = lines[index].replace(old, new)
    target.write_text("\n".join(lines) + "\n")

    start = time.time()
    with open(work / "log.txt", "w") as log:
        drawn = verdict(run_test(test, work / "rtl", work, cases, log))
        if drawn == "failed":
            return ident, "killed", test, time.time() - start
        if drawn != "passed":
            return ident, drawn, test, time.time() - start

        # Run the catcher on a survivor
        if ident in catchers:
            catcher = catchers[ident]
            log.write(f"mutants: survived {test}, running catcher {catcher}\n")
            log.flush()
            caught = verdict(run_test(catcher, work / "rtl", work / "catch", cases, log))
            status = {"failed": "caught", "passed": "survived"}.get(caught, caught)
            return ident, status, catcher, time.time() - start

        # Run the equivalence proof on a survivor
        if ident in proofs:
            log.write(f"mutants: survived {test}, running proof {proofs[ident].name}\n")
            log.flush()
            result = subprocess.run(["bash", str(ROOT / "dv/mutants/eqy/run_eqy.sh"), str(proofs[ident]),
                                     str(work / "rtl"), str(work / "eqy")],
                                    cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)
            status = "proved" if result.returncode == 0 else "proof-failed"
            return ident, status, proofs[ident].name, time.time() - start
    return ident, "survived", test, time.time() - start


def run_baseline(test, out_root):
    """Run a drawn or catcher test on the product RTL, where it must pass."""
    work = out_root / "baseline"
    name = test.split(":", 1)[-1].replace("@", ".").replace(",", "_").replace("*", ".x")
    if test.startswith("hist:"):
        name = "hist_" + name
    work.mkdir(parents=True, exist_ok=True)
    start = time.time()
    with open(work / f"{name}.log", "w") as log:
        code = run_test(test, ROOT / "rtl", work / name, out_root / "cases", log)
    shutil.rmtree(work / name, ignore_errors=True)
    return test, verdict(code), time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--out", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("JOBS", "4")))
    parser.add_argument("--only", nargs="*")
    args = parser.parse_args()
    started = time.time()

    # Read the table, the waivers, the catchers and the proofs
    table = Path(args.table)
    rows = read_rows(table, 9)
    waived = dict(read_rows(table.with_name("waivers.tsv"), 2))
    catchers = {ident: test for ident, test, _ in read_rows(table.with_name("catchers.tsv"), 3)}
    proofs = {path.stem: path.resolve() for path in sorted(table.with_name("eqy").glob("*.eqy"))}
    known = {row[0] for row in rows}
    everywhere = set(known)
    for other in sibling_tables(table):
        if other.resolve() != table.resolve():
            everywhere |= {row[0] for row in read_rows(other, 9)}
    for ident in sorted(set(waived) | set(catchers) | set(proofs)):
        if ident not in everywhere:
            raise SystemExit(f"mutants: {ident} is resolved but in no table beside {table}")
    for ident in sorted((set(waived) & set(catchers)) | (set(waived) & set(proofs)) | (set(catchers) & set(proofs))):
        raise SystemExit(f"mutants: {ident} is resolved more than once")

    # Keep the resolutions of this table, because the files serve every table beside it
    waived = {ident: reason for ident, reason in waived.items() if ident in known}
    catchers = {ident: test for ident, test in catchers.items() if ident in known}
    proofs = {ident: path for ident, path in proofs.items() if ident in known}

    # Find each row's line by its text and report moved and gone rows
    located = {}
    gone = []
    for ident, _, _, name, number, _, old, _, _ in rows:
        found, copies = locate(ROOT / name, int(number), old)
        if found is None:
            gone.append(ident)
            if not (ROOT / name).is_file():
                where = f"{name} is missing"
            elif copies == 0:
                where = f"text not in {name}"
            else:
                where = f"text on {copies} lines of {name}, none of them line {number}"
            print(f"mutants: GONE {ident} ({where}): {old}", flush=True)
        elif found != int(number):
            print(f"mutants: {ident} moved from {name}:{number} to line {found}", flush=True)
        located[ident] = found
    if gone:
        print(f"mutants: the table holds gone rows ({' '.join(gone)}), remove them and draw replacements",
              flush=True)

    if args.only:
        unknown = sorted(set(args.only) - known)
        if unknown:
            raise SystemExit(f"mutants: {' '.join(unknown)} not in {table}")
        rows = [row for row in rows if row[0] in args.only]
    rows = [row for row in rows if located[row[0]] is not None]
    out_root = Path(args.out).resolve()
    out_root.mkdir(parents=True, exist_ok=True)

    cases = out_root / "cases"
    wanted = {row[8] for row in rows} | {catchers[row[0]] for row in rows if row[0] in catchers}

    # Refuse a test name that no runner takes before anything is generated
    for test in sorted(wanted):
        if not (test.startswith(("top:", "coin:", "hist:")) or test == "knn_unit" or HIST_UNIT_NAME.match(test)):
            raise SystemExit(f"mutants: unknown test {test}")

    # Generate each case once per parameter set or build
    folders = {}
    for test in sorted(test for test in wanted if test.startswith("top:")):
        folder = case_folder(test, cases)
        case, params, _ = parse_test(test)
        folders[folder] = (case, params)
    for folder, (case, params) in sorted(folders.items()):
        print(f"mutants: generating {case} at {params}", flush=True)
        subprocess.run([sys.executable, str(ROOT / "dv/model/gen_tests.py"), case, "--params", params,
                        "--out", str(folder)], cwd=ROOT, check=True, stdout=subprocess.DEVNULL)
    for test in sorted(test for test in wanted if test.startswith("coin:")):
        case, build = parse_coin(test)
        print(f"mutants: generating {case} at the {build} coincidence build", flush=True)
        subprocess.run([sys.executable, str(ROOT / "dv/coin/model/gen_tests.py"), case, "--build", build,
                        "--out", str(case_folder(test, cases))], cwd=ROOT, check=True,
                       stdout=subprocess.DEVNULL)
    for test in sorted(test for test in wanted if test.startswith("hist:")):
        case, build = parse_hist(test)
        print(f"mutants: generating {case} at the {build} histogrammer build", flush=True)
        subprocess.run([sys.executable, str(ROOT / "dv/hist/model/gen_tests.py"), case, "--build", build,
                        "--out", str(case_folder(test, cases))], cwd=ROOT, check=True,
                       stdout=subprocess.DEVNULL)
    # A kill counts only when the same test passes on the product RTL
    baselines = sorted({row[8] for row in rows} | {catchers[row[0]] for row in rows if row[0] in catchers})
    print(f"mutants: {len(rows)} rows, {len(baselines)} baselines, {args.jobs} jobs", flush=True)

    # Run the baselines and the rows in one pool
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        baseline_jobs = [pool.submit(run_baseline, test, out_root) for test in baselines]
        row_jobs = [pool.submit(run_one, row, located[row[0]], out_root, catchers, proofs) for row in rows]
        clean = {}
        for job in baseline_jobs:
            test, result, elapsed = job.result()
            clean[test] = result
            print(f"mutants: baseline {test} {result} on the product RTL ({elapsed:.0f} s)", flush=True)
        results = []
        for job in row_jobs:
            ident, status, how, elapsed = job.result()
            if status == "killed" and clean[how] != "passed":
                status = "test-broken"
            if status == "caught" and clean[how] != "passed":
                status = "catcher-broken"
            if status == "survived" and ident in waived:
                status = "waived"
                how = waived[ident]
            print(f"mutants: {ident} {status} ({elapsed:.0f} s)", flush=True)
            results.append((ident, status, how, elapsed))

    # Summarize the table
    resolved = {"killed", "caught", "proved", "waived"}
    results += [(ident, "gone", "line not found", 0.0) for ident in gone]
    failed = [(ident, status) for ident, status, _, _ in results if status not in resolved]
    if len(waived) > 2:
        failed.append(("waivers", f"{len(waived)} waived, at most 2 allowed"))
    print("\nmutants: id   status        by")
    for ident, status, how, _ in results:
        print(f"mutants: {ident}  {status:<13} {how}")
    counts = {status: sum(1 for result in results if result[1] == status)
              for status in sorted({result[1] for result in results})}
    print("mutants: " + ", ".join(f"{count} {status}" for status, count in counts.items() if count)
          + f", in {time.time() - started:.0f} s")
    for ident, status in failed:
        print(f"mutants: FAIL {ident} {status}")
    print("mutants: PASS" if not failed else "mutants: FAIL")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
