#!/usr/bin/env python3
"""Measure line and branch coverage of the Thyone-PET RTL over the top-level tests."""

import argparse
import hashlib
import importlib.util
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
HERE = REPO / "dv" / "coverage"
RUNNER = REPO / "dv" / "tb" / "run_tests.py"
GENERATOR = REPO / "dv" / "model" / "gen_tests.py"
COVER_FILE = HERE / "thy_cov_points.sv"
COIN_RUNNER = REPO / "dv" / "coin" / "tb" / "run_tests.py"
COIN_REGRESSION = REPO / "dv" / "coin" / "run_regression.py"
COIN_COVER_FILE = HERE / "thy_coin_cov_points.sv"
DEFAULT_BUILD = Path("/work/build/coverage")
THRESHOLD = 90.0

DATA_ERROR = 2
BUILD_ERROR = 3
REBUILT = 4

# Coincidence processor cases, each run at both builds. The default build
# carries the measurement, and the small build adds the flop form of the store
# RAMs, which only arrays of 4,096 bits or less use. The target cases measure
# throughput and add no coverage, so they are left out.
COIN_BUILDS = ("default", "small")
COIN_CASES = [
    "smoke", "closing_bound", "delay_max", "discard_stream", "drain_stalled", "energy_edges",
    "equal_times", "group_limits", "idle_burst", "joint_rules", "late_early", "no_time",
    "order_errors", "policies", "random_mix", "region_full", "registers", "reset_mid",
    "snapshots", "stall_wrap", "sync_jump", "window_edges", "wraps", "early_wrap",
    "cover_group_sizes",
]


# Generate coincidence processor folders exactly as its regression does
coin_spec = importlib.util.spec_from_file_location("coin_regression", COIN_REGRESSION)
coin_regression = importlib.util.module_from_spec(coin_spec)
coin_spec.loader.exec_module(coin_regression)


def log(text=""):
    print(text, flush=True)


def rtl_dir():
    return Path(os.environ.get("THY_RTL_DIR", REPO / "rtl")).resolve()


def snapshot_rtl(build):
    """Copy the RTL into the build folder and point the runner at the copy."""
    # Other work can change rtl/ while the tests run, so every build and every
    # line number of the report refer to one frozen copy.
    source = rtl_dir()
    copy = build / "rtl"
    if copy.exists():
        shutil.rmtree(copy)
    shutil.copytree(source, copy)
    os.environ["THY_RTL_DIR"] = str(copy)
    log(f"rtl: snapshot of {source} in {copy}")
    return copy


def rtl_sources(folder):
    """Return the measured RTL files and the interface files left out."""
    measured = []
    interfaces = []
    for path in sorted(folder.glob("*.sv")):
        text = path.read_text()
        logic = re.search(r"\b(always\w*|assign)\b", text)
        if re.search(r"^\s*interface\b", text, re.M) and not logic:
            interfaces.append(path)
        else:
            measured.append(path)
    return measured, interfaces


def verilator_flags(cover_file=COVER_FILE, macro="THY_COV_DIGEST"):
    # The runner hashes only its own sources, so the digest of the cover
    # file goes on the command line to force a rebuild when it changes.
    digest = hashlib.sha256(cover_file.read_bytes()).hexdigest()[:16]
    return f"--coverage-line --coverage-user -D{macro}={digest} {cover_file}"


def generate_tests(build):
    folder = build / "tests"
    log(f"generate: writing the test folders to {folder}")
    if folder.exists():
        shutil.rmtree(folder)
    command = [sys.executable, str(GENERATOR), "short", "--out", str(folder),
               "--cache", str(build / "cache")]
    result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    (build / "generate.log").write_text(result.stdout)
    if result.returncode != 0:
        log(result.stdout[-3000:])
        sys.exit(f"generate: FAILED, see {build / 'generate.log'}")
    return folder


def run_one(build, test, flags, first=False):
    """Run one test through the runner in its own folder, so that its coverage.dat is kept apart."""
    work = build / "runs" / test.name
    work.mkdir(parents=True, exist_ok=True)
    data = work / "coverage.dat"
    if data.exists():
        data.unlink()
    command = [sys.executable, str(RUNNER), "--build", str(build / "obj"), "--out",
               str(build / "runs"), "--flags", flags, str(test)]
    start = time.time()
    result = subprocess.run(command, cwd=work, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            text=True)
    (work / "runner.log").write_text(result.stdout)
    if ": verilating " in result.stdout and not first:
        result.returncode = REBUILT
    return test.name, result.returncode, data if data.exists() else None, time.time() - start


def run_tests(build, tests, jobs):
    flags = verilator_flags()
    results = []

    # Run the first test of every parameter set alone, so that it builds the
    # binary before parallel runs look for it
    sys.dont_write_bytecode = True
    sys.path.insert(0, str(RUNNER.parent))
    import run_tests as runner

    firsts = {}
    for test in tests:
        key = tuple(sorted(runner.read_params(test, {}).items()))
        firsts.setdefault(key, test)
    log(f"run: {len(tests)} tests, {len(firsts)} parameter sets, build in {build / 'obj'}")
    for test in firsts.values():
        outcome = run_one(build, test, flags, first=True)
        if outcome[1] == BUILD_ERROR:
            log((build / "runs" / test.name / "runner.log").read_text()[-3000:])
            sys.exit("run: the coverage build FAILED")
        results.append(outcome)
        report_run(outcome, len(results), len(tests), build)

    rest = [test for test in tests if test not in firsts.values()]
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = [pool.submit(run_one, build, test, flags) for test in rest]
        for future in futures:
            outcome = future.result()
            results.append(outcome)
            report_run(outcome, len(results), len(tests), build)
    return results


def report_run(outcome, index, total, build):
    name, code, data, seconds = outcome
    verdict = "PASS" if code == 0 else f"FAIL, see {build / 'runs' / name / 'runner.log'}"
    if code == REBUILT:
        verdict = "FAIL, the runner rebuilt the testbench because a source changed during the run"
    note = "" if data else ", no coverage.dat"
    log(f"[{index}/{total}] {name}: {verdict}{note} ({seconds:.1f} s)")


def merge(build, files):
    """Merge the data files into one file, an lcov info file and annotated sources in ``build``."""
    merged = build / "merged.dat"
    info = build / "coverage.info"
    annotated = build / "annotated"
    log(f"merge: {len(files)} data files into {merged}")
    steps = [
        ["verilator_coverage", "--write", str(merged), *map(str, files)],
        ["verilator_coverage", "--write-info", str(info), str(merged)],
        ["verilator_coverage", "--annotate", str(annotated), "--annotate-min", "1", str(merged)],
    ]
    if annotated.exists():
        shutil.rmtree(annotated)
    for command in steps:
        result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                text=True)
        if result.returncode != 0:
            log(result.stdout[-3000:])
            log(f"merge: {command[1]} FAILED")
            sys.exit(DATA_ERROR)
    return merged, info


def read_points(path):
    """Parse a Verilator coverage data file into a list of key dictionaries with a count."""
    points = []
    try:
        lines = path.read_text(errors="strict").splitlines()
    except (OSError, UnicodeDecodeError) as error:
        log(f"data: cannot read {path}: {error}")
        sys.exit(DATA_ERROR)
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        log(f"data: {path} is not a Verilator coverage file")
        sys.exit(DATA_ERROR)
    for line in lines[1:]:
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            log(f"data: {path}: unreadable line {line[:80]!r}")
            sys.exit(DATA_ERROR)
        keys = {}
        for field in match.group(1).split("\x01")[1:]:
            key, _, value = field.partition("\x02")
            keys[key] = value
        keys["count"] = int(match.group(2))
        points.append(keys)
    return points


def read_info(path):
    """Return {file: ({line: count}, [(line, name, count)])} from an lcov info file."""
    files = {}
    current = None
    for line in path.read_text().splitlines():
        if line.startswith("SF:"):
            current = files.setdefault(str(Path(line[3:]).resolve()), ({}, []))
        elif line.startswith("DA:") and current is not None:
            number, count = line[3:].split(",")[:2]
            current[0][int(number)] = max(current[0].get(int(number), 0), int(count))
        elif line.startswith("BRDA:") and current is not None:
            number, _, name, count = line[5:].split(",")
            current[1].append((int(number), name, 0 if count == "-" else int(count)))
        elif line == "end_of_record":
            current = None
    if not files:
        log(f"data: {path} holds no source files")
        sys.exit(DATA_ERROR)
    return files


class Exclusion:
    def __init__(self, where, path, selector, arm, reason):
        self.where = where
        self.path = path
        self.selector = selector
        self.arm = arm
        self.reason = reason
        self.matched = 0
        self.hit = []

    def covers(self, number, text):
        if self.selector.startswith("/"):
            return re.search(self.selector[1:-1], text) is not None
        first, _, last = self.selector.partition("-")
        return int(first) <= number <= int(last or first)


def read_exclusions(path, folder):
    exclusions = []
    if not path.exists():
        log(f"exclusions: {path} not found")
        sys.exit(DATA_ERROR)
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        match = re.fullmatch(r"\s*(\S+)\s+(\d+(?:-\d+)?|/.*?/)(?:@(\w+))?\s+(.*\S)\s*", line)
        if not match:
            log(f"exclusions: {path.name}:{number}: needs a file, a line range or /pattern/ "
                "and a reason")
            sys.exit(DATA_ERROR)
        source = (folder / Path(match.group(1)).name).resolve()
        if not source.exists():
            log(f"exclusions: {path.name}:{number}: no file {source}")
            sys.exit(DATA_ERROR)
        exclusions.append(Exclusion(f"{path.name}:{number}", source, match.group(2),
                                    match.group(3), match.group(4)))
    return exclusions


def measure(info, sources, exclusions):
    """Apply the exclusions and return per-file rows and the missed lines."""
    rows = []
    missed = {}
    dropped_points = []
    for source in sources:
        lines, branches = info.get(str(source), ({}, []))
        text = source.read_text().splitlines()
        rules = [rule for rule in exclusions if rule.path == source]

        # Drop excluded lines with their branches, or single branch arms
        excluded = set()
        excluded_arms = set()
        for number in set(lines) | {b[0] for b in branches}:
            content = text[number - 1] if number <= len(text) else ""
            for rule in rules:
                if not rule.covers(number, content):
                    continue
                dropped_points.append(f"{source.name}:{number}{'@' + rule.arm if rule.arm else ''}"
                                      f"  ({rule.where})  {content.strip()}")
                if rule.arm:
                    arms = [b for b in branches if b[0] == number and b[1] == rule.arm]
                    excluded_arms.update((number, rule.arm) for _ in arms)
                    rule.matched += len(arms)
                    rule.hit += [number for b in arms if b[2] > 0]
                else:
                    excluded.add(number)
                    rule.matched += 1
                    if lines.get(number, 0) > 0:
                        rule.hit.append(number)
        kept_lines = {n: c for n, c in lines.items() if n not in excluded}
        kept_branches = [b for b in branches
                         if b[0] not in excluded and (b[0], b[1]) not in excluded_arms]

        line_hit = sum(1 for c in kept_lines.values() if c > 0)
        branch_hit = sum(1 for b in kept_branches if b[2] > 0)
        dropped = len(lines) - len(kept_lines) + len(branches) - len(kept_branches)
        rows.append((source.name, line_hit, len(kept_lines), branch_hit, len(kept_branches),
                     dropped))

        # Keep the missed lines and branches for the report
        gaps = sorted({n for n, c in kept_lines.items() if c == 0}
                      | {b[0] for b in kept_branches if b[2] == 0})
        if gaps:
            missed[source.name] = [
                (n, lines.get(n, 0), [b[1] for b in kept_branches if b[0] == n and b[2] == 0],
                 text[n - 1].strip() if n <= len(text) else "") for n in gaps]
    return rows, missed, dropped_points


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def format_table(rows):
    out = [f"{'File':<24} {'Lines':>13} {'%':>6} {'Branches':>13} {'%':>6} {'Excl.':>6}"]
    for name, line_hit, line_total, branch_hit, branch_total, excluded in rows:
        if line_total == 0 and branch_total == 0:
            out.append(f"{name:<24} {'no logic':>13}")
            continue
        out.append(f"{name:<24} {f'{line_hit}/{line_total}':>13} "
                   f"{percent(line_hit, line_total):>6.1f} "
                   f"{f'{branch_hit}/{branch_total}':>13} "
                   f"{percent(branch_hit, branch_total):>6.1f} {excluded:>6}")
    return out


def run_coin(build, jobs):
    """Generate and run the coincidence processor cases, return (failed names, data files)."""
    tests = build / "tests"
    if tests.exists():
        shutil.rmtree(tests)
    log(f"coin: {len(COIN_CASES) * len(COIN_BUILDS)} runs over {len(COIN_BUILDS)} builds, "
        f"build in {build / 'obj'}")
    flags = verilator_flags(COIN_COVER_FILE, "THY_COIN_COV_DIGEST")
    failed = []
    files = []
    for build_name in COIN_BUILDS:
        # Generate the folders of this build
        folder = tests / build_name
        done = []
        with ThreadPoolExecutor(max_workers=jobs) as pool:
            futures = {case: pool.submit(coin_regression.generate, case, build_name, folder / case)
                       for case in COIN_CASES}
            for case, future in futures.items():
                ok, seconds = future.result()
                verdict = "done" if ok else f"FAILED, see {folder / (case + '.gen.log')}"
                log(f"generate {build_name}/{case}: {verdict} ({seconds:.1f} s)")
                if ok:
                    done.append(case)
                else:
                    failed.append(f"{build_name}/{case}")
        if not done:
            continue

        # Build once for the build and run its folders
        command = [sys.executable, str(COIN_RUNNER), *[str(folder / case) for case in done],
                   "--defs", build_name, "--build", str(build / "obj"), "--jobs", str(jobs),
                   "--flags", flags]
        results = {}
        process = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                   text=True, errors="replace")
        for line in process.stdout:
            line = line.rstrip()
            log(f"  {build_name}: {line}" if line else "")
            match = re.match(r"^\[\d+/\d+\] (\S+): (PASS|FAIL)\b", line)
            if match:
                results[match.group(1)] = match.group(2) == "PASS"
        if process.wait() == BUILD_ERROR:
            log(f"coin: the {build_name} coverage build FAILED")
            sys.exit(BUILD_ERROR)

        # Keep the data of every run, and stop on a passing run without data
        for case in done:
            data = folder / case / "coverage.dat"
            passed = results.get(case, False)
            if not passed:
                failed.append(f"{build_name}/{case}")
            if data.exists():
                files.append(data)
            elif passed:
                log(f"data: {build_name}/{case} passed but left no coverage.dat")
                sys.exit(DATA_ERROR)
    return failed, files


def cover_points(merged, per_test, cover_file=COVER_FILE):
    """Return (label, count, tests that hit it, order) for every point of a cover file."""
    def label(point):
        if Path(point.get("f", "")).name != cover_file.name:
            return None
        if point.get("page", "").startswith("v_user/"):
            return point["o"]
        if point.get("page", "").startswith("v_covergroup/"):
            return point["h"]
        return None

    found = {}
    for point in read_points(merged):
        name = label(point)
        if name is not None:
            found[name] = [(int(point["l"]), name), point["count"], []]
    for name, points in per_test.items():
        for point in points:
            key = label(point)
            if key in found and point["count"]:
                found[key][2].append(name)
    return sorted(((key, count, tests, order) for key, (order, count, tests) in found.items()),
                  key=lambda item: item[3])


def measure_block(build, info, sources, exclusions, title):
    """Measure one block, write its lists of missed and excluded lines, return the figures."""
    for source in sources:
        if str(source) not in info and re.search(r"\b(always\w*|assign)\b", source.read_text()):
            log(f"data: no coverage points for {source.name}, which contains logic")
            sys.exit(DATA_ERROR)
    rows, missed, dropped_points = measure(info, sources, exclusions)
    (build / "excluded.txt").write_text("\n".join(dropped_points) + "\n")
    line_hit = sum(r[1] for r in rows)
    line_total = sum(r[2] for r in rows)
    branch_hit = sum(r[3] for r in rows)
    branch_total = sum(r[4] for r in rows)
    line_percent = percent(line_hit, line_total)
    branch_percent = percent(branch_hit, branch_total)

    report = [title, ""]
    report += format_table(rows)
    report += ["", f"overall lines    {line_hit}/{line_total} = {line_percent:.2f} %",
               f"overall branches {branch_hit}/{branch_total} = {branch_percent:.2f} %", ""]
    return report, missed, line_percent, branch_percent


def report_points(points):
    report = ["Cover points", ""]
    report.append(f"{'Point':<36} {'Count':>9} {'Result':<7} Tests")
    for label, count, tests, _ in points:
        result = "hit" if count else "MISSED"
        report.append(f"{label:<36} {count:>9} {result:<7} {' '.join(tests)}")
    hit_points = sum(1 for p in points if p[1])
    report += ["", f"cover points hit: {hit_points} of {len(points)}", ""]
    return report


def report_gaps(build, exclusions, missed):
    """Report the exclusions that matched nothing or hide executed lines, and list the gaps."""
    report = []
    for rule in exclusions:
        if not rule.matched:
            report.append(f"exclusion {rule.where} matches no coverage point")
        if rule.hit:
            report.append(f"exclusion {rule.where} hides executed lines "
                          f"{', '.join(map(str, sorted(set(rule.hit))))}")

    gaps = [""]
    for name, entries in missed.items():
        gaps.append(f"{name}")
        for number, count, arms, content in entries:
            arms_text = f" [{' '.join(arms)} not taken]" if arms else ""
            gaps.append(f"  {number:>4} {count:>9}{arms_text}  {content}")
    (build / "missed.txt").write_text("\n".join(gaps[1:]) + "\n")

    report.append(f"missed lines and branches listed in {build / 'missed.txt'}")
    report.append(f"excluded lines and branches listed in {build / 'excluded.txt'}")
    return report


def engine(args, build, folder):
    """Measure the engine, print its report and return its exit code."""
    start = time.time()
    sources, interfaces = rtl_sources(folder)
    exclusions = read_exclusions(args.exclusions, folder)
    log(f"rtl: {len(sources)} files measured, "
        f"{len(interfaces)} interface files without logic left out")

    # Run every test with its own coverage file
    failed = []
    if args.report_only:
        files = sorted((build / "runs").glob("*/coverage.dat"))
    else:
        tests_folder = (args.tests or generate_tests(build)).resolve()
        tests = sorted(p.parent for p in tests_folder.glob("*/stim.txt"))
        if not tests:
            sys.exit(f"run: no test folders in {tests_folder}")
        results = run_tests(build, tests, args.jobs)
        failed = [name for name, code, _, _ in results if code != 0]
        files = [data for _, _, data, _ in results if data]
        if len(files) != len(results):
            log("data: some tests left no coverage.dat")
            sys.exit(DATA_ERROR)
    if not files:
        log(f"data: no coverage.dat under {build / 'runs'}")
        sys.exit(DATA_ERROR)

    # Merge and measure
    merged, info_path = merge(build, files)
    info = read_info(info_path)
    report, missed, line_percent, branch_percent = measure_block(
        build, info, sources, exclusions, "Line and branch coverage")

    # Report the cover points and the tests that hit them
    per_test = {path.parent.name: read_points(path) for path in files}
    report += report_points(cover_points(merged, per_test))
    report += report_gaps(build, exclusions, missed)
    (build / "report.txt").write_text("\n".join(report) + "\n")
    for line in report:
        log(line)

    # Judge the figures and the runs
    log(f"\ntotal time {time.time() - start:.0f} s")
    if failed:
        log(f"FAIL: {len(failed)} tests failed: {' '.join(failed)}")
        return 1
    if line_percent < args.threshold or branch_percent < args.threshold:
        log(f"FAIL: coverage under {args.threshold:g} % "
            f"(lines {line_percent:.2f} %, branches {branch_percent:.2f} %)")
        return 1
    log(f"PASS: lines {line_percent:.2f} %, branches {branch_percent:.2f} %")
    return 0


def coin(args, build, folder):
    """Measure the coincidence processor, print its report and return its exit code."""
    start = time.time()
    build = build / "coin"
    build.mkdir(parents=True, exist_ok=True)
    sources, interfaces = rtl_sources(folder / "coin")
    exclusions = read_exclusions(args.coin_exclusions, folder / "coin")
    log(f"coin rtl: {len(sources)} files measured, "
        f"{len(interfaces)} interface files without logic left out")

    # Run every case with its own coverage file
    failed = []
    if args.report_only:
        files = sorted((build / "tests").glob("*/*/coverage.dat"))
    else:
        failed, files = run_coin(build, args.jobs)
    if not files:
        log(f"data: no coverage.dat under {build / 'tests'}")
        sys.exit(DATA_ERROR)

    # Merge and measure
    merged, info_path = merge(build, files)
    info = read_info(info_path)
    report, missed, line_percent, branch_percent = measure_block(
        build, info, sources, exclusions, "Coincidence processor line and branch coverage")

    # Report the cover points and the cases that hit them
    per_test = {f"{path.parent.parent.name}/{path.parent.name}": read_points(path)
                for path in files}
    points = cover_points(merged, per_test, COIN_COVER_FILE)
    if not points:
        log(f"data: no cover points of {COIN_COVER_FILE.name} in {merged}")
        sys.exit(DATA_ERROR)
    report += report_points(points)
    report += report_gaps(build, exclusions, missed)
    (build / "report.txt").write_text("\n".join(report) + "\n")
    for line in report:
        log(line)

    # Judge the figures, the cover points and the runs
    log(f"\ncoin time {time.time() - start:.0f} s")
    missed_points = [label for label, count, _, _ in points if not count]
    verdict = 0
    if failed:
        log(f"FAIL: {len(failed)} coin runs failed: {' '.join(failed)}")
        verdict = 1
    if line_percent < args.threshold or branch_percent < args.threshold:
        log(f"FAIL: coin coverage under {args.threshold:g} % "
            f"(lines {line_percent:.2f} %, branches {branch_percent:.2f} %)")
        verdict = 1
    if missed_points:
        log(f"FAIL: {len(missed_points)} coin cover points missed: {' '.join(missed_points)}")
        verdict = 1
    if not verdict:
        log(f"PASS: coin lines {line_percent:.2f} %, branches {branch_percent:.2f} %, "
            f"{len(points)} of {len(points)} cover points hit")
    return verdict


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=Path, default=DEFAULT_BUILD, help="build folder")
    parser.add_argument("--tests", type=Path,
                        help="folder of engine test folders (default: generate them in the build "
                             "folder)")
    parser.add_argument("--jobs", type=int, default=2, help="tests run at once")
    parser.add_argument("--threshold", type=float, default=THRESHOLD,
                        help="lowest passing line and branch coverage in percent")
    parser.add_argument("--exclusions", type=Path, default=HERE / "exclusions.txt")
    parser.add_argument("--coin-exclusions", type=Path, default=HERE / "coin_exclusions.txt")
    parser.add_argument("--block", choices=("all", "engine", "coin"), default="all",
                        help="block to measure")
    parser.add_argument("--report-only", action="store_true",
                        help="reuse the coverage data of the last run")
    args = parser.parse_args()

    start = time.time()
    build = args.build.resolve()
    build.mkdir(parents=True, exist_ok=True)
    if args.report_only:
        folder = build / "rtl"
        if not folder.is_dir():
            log(f"data: no earlier run in {build}")
            sys.exit(DATA_ERROR)
    else:
        folder = snapshot_rtl(build)

    # Measure each block, then judge both
    verdicts = {}
    if args.block in ("all", "engine"):
        verdicts["engine"] = engine(args, build, folder)
    if args.block in ("all", "coin"):
        log("")
        verdicts["coin"] = coin(args, build, folder)
    log(f"\nrun time {time.time() - start:.0f} s")
    for name, code in verdicts.items():
        log(f"{name}: {'PASS' if code == 0 else 'FAIL'}")
    return 1 if any(verdicts.values()) else 0


if __name__ == "__main__":
    sys.exit(main())
