#!/usr/bin/env python3
"""Build the histogrammer testbench and run test folders."""

import argparse
import concurrent.futures
import hashlib
import os
import shlex
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path

REPO = Path(__file__).resolve().parents[3]
TB_DIR = REPO / "dv" / "hist" / "tb"
CHECKER = REPO / "dv" / "hist" / "model" / "check.py"
MACRO_MODEL = REPO / "dv" / "macros" / "fakeregfile_128x64.sv"

MACROS = ["THY_HIST_PENDING", "THY_HIST_BIN_W", "THY_HIST_RINGS_MAX"]
BUILDS = {
    "default": (64, 16, 128),
    "small": (4, 16, 16),
    "wide": (16, 32, 64),
    "odd": (13, 16, 48),
}
TB_FILES = [
    "thy_hist_tb_pkg.sv",
    "thy_hist_tb_source.sv",
    "thy_hist_tb_apb.sv",
    "thy_hist_tb_memory.sv",
    "thy_hist_tb_monitor.sv",
    "thy_hist_tb.sv",
]
STIMULUS = ("test.cfg", "reset.txt", "records.txt", "frame.txt", "apb.txt", "memory.cfg",
            "errors.txt", "preset.txt", "stray.txt")
BUILD_ERROR = 3

print_lock = threading.Lock()
stopped = threading.Event()


def say(text):
    with print_lock:
        print(text, flush=True)


def build_macros(name):
    return dict(zip(MACROS, BUILDS[name]))


def parse_defs(text):
    """Return the macros of --defs, a build name or NAME=VALUE words."""
    if text in BUILDS:
        return build_macros(text)
    macros = build_macros("default")
    for word in text.replace(",", " ").split():
        name, equals, value = word.partition("=")
        name = name.removeprefix("+define+")
        if not equals or name not in MACROS or not value.isdigit():
            sys.exit(f"--defs: cannot read {word!r}, expected a build name or "
                     f"{MACROS[0]}=VALUE words")
        macros[name] = int(value)
    return macros


def set_name(macros):
    for name in BUILDS:
        if build_macros(name) == macros:
            return name
    return "_".join(str(macros[m]) for m in MACROS)


def read_config(folder):
    config = {}
    for line in (folder / "test.cfg").read_text().splitlines():
        key, equals, value = line.split("#", 1)[0].partition("=")
        if equals:
            config[key.strip()] = value.strip()
    return config


def find_tests(paths):
    tests = []
    for path in paths:
        path = Path(path).resolve()
        if (path / "test.cfg").exists():
            tests.append(path)
        elif path.is_dir():
            found = sorted(p.parent for p in path.glob("*/test.cfg"))
            if not found:
                sys.exit(f"{path}: no test folders")
            tests += found
        else:
            sys.exit(f"{path}: not a test folder")
    return tests


def rtl_dir():
    """Return the folder that stands in for rtl/, a planted-fault copy under THY_RTL_DIR."""
    return Path(os.environ.get("THY_RTL_DIR") or REPO / "rtl").resolve()


def listed_files(rtl):
    """Return the files of thy_hist.f, each taken from ``rtl`` instead of rtl/."""
    files = []
    for line in (rtl / "thy_hist.f").read_text().splitlines():
        words = line.split("//", 1)[0].split("#", 1)[0].split()
        if not words:
            continue
        name = Path(words[0])
        if name.parts[0] == "rtl":
            name = name.relative_to("rtl")
        files.append(rtl / name)
    return files


def copy_stimulus(tests, out):
    """Copy the stimulus files of every folder to its own folder under ``out``."""
    copies = []
    for test in tests:
        copy = out.resolve() / test.name
        if copy == test:
            copies.append(test)
            continue
        shutil.rmtree(copy, ignore_errors=True)
        copy.mkdir(parents=True)
        for name in STIMULUS:
            if (test / name).exists():
                shutil.copy2(test / name, copy / name)
        copies.append(copy)
    return copies


def sources(dut):
    """Return the source files of the build and None, or None and the reason it cannot run."""
    rtl = rtl_dir()
    tb = [TB_DIR / name for name in TB_FILES]
    package = rtl / "hist" / "thy_hist_pkg.sv"
    if dut:
        files = [package] + [Path(f).resolve() for f in dut if Path(f).name != package.name]
    else:
        if not (rtl / "thy_hist.f").exists():
            return None, f"{rtl / 'thy_hist.f'} does not exist"
        files = listed_files(rtl) + sorted((rtl / "hist" / "chk").glob("*.sv")) + [MACRO_MODEL]
    missing = [str(f) for f in files if not f.exists()]
    if missing:
        return None, f"{missing[0]} does not exist"
    return files + tb, None


def build(macros, build_root, dut, flags, rebuild):
    """Build the testbench for one parameter set, return the binary or None."""
    name = set_name(macros) + ("_dut" if dut else "")

    # Keep runs on different RTL copies in their own build folders
    tag = os.environ.get("THY_BUILD_TAG")
    if tag:
        name += f"_{tag}"
    obj = build_root / name
    binary = obj / "Vthy_hist_tb"
    depends, missing = sources(dut)
    if depends is None:
        say(f"build {name}: FAILED, {missing}")
        return None

    command = [
        "verilator", "--binary", "--timing", "--assert", "-j", "2",
        "--x-initial", "unique", "--x-assign", "unique",
        "--timescale", "1ns/1ps", "--top-module", "thy_hist_tb",
        "-Mdir", str(obj), "-o", binary.name,
        *[f"+define+{m}={v}" for m, v in macros.items()],
        *flags,
        *[str(f) for f in depends],
    ]

    # Skip the build when nothing changed
    digest = hashlib.sha256(" ".join(command).encode())
    for path in depends:
        digest.update(str(path).encode())
        digest.update(path.read_bytes())
    stamp = obj / "build.sha256"
    if not rebuild and binary.exists() and stamp.exists() and stamp.read_text() == digest.hexdigest():
        say(f"build {name}: up to date")
        return binary

    say(f"build {name}: verilating")
    obj.mkdir(parents=True, exist_ok=True)
    stamp.unlink(missing_ok=True)
    log = obj / "build.log"
    start = time.time()
    with open(log, "w") as out:
        out.write(shlex.join(command) + "\n")
        out.flush()
        try:
            code = subprocess.run(command, cwd=REPO, stdout=out, stderr=subprocess.STDOUT).returncode
        except OSError as error:
            out.write(f"cannot run verilator: {error}\n")
            code = None
    if code != 0:
        errors = [line for line in log.read_text(errors="replace").splitlines()
                  if line.startswith("%Error") or line.startswith("%Warning")]
        for line in errors[:20]:
            say(f"    {line}")
        say(f"build {name}: FAILED, see {log}")
        return None
    stamp.write_text(digest.hexdigest())
    say(f"build {name}: done in {time.time() - start:.0f} s")
    return binary


def simulate(binary, test, config, seed, progress, timeout, reseed):
    """Run one folder, return (passed, reason, cycles, seconds)."""
    for old in list(test.glob("mon_*.txt")) + [test / "sim.log", test / "check.log"]:
        old.unlink(missing_ok=True)

    command = [str(binary), f"+test={test}", "+verilator+rand+reset+2",
               f"+verilator+seed+{seed}", f"+progress={progress}"]
    if reseed:
        command.append(f"+seed={seed}")
    log = test / "sim.log"
    start = time.time()
    with open(log, "w") as out:
        process = subprocess.Popen(command, cwd=test, stdout=subprocess.PIPE,
                                   stderr=subprocess.STDOUT, text=True, errors="replace")
        timer = threading.Timer(timeout, process.kill)
        timer.start()
        for line in process.stdout:
            out.write(line)
            if progress and line.startswith("thy_hist_tb: cycle "):
                say(f"    {test.name}: {line[len('thy_hist_tb: '):].rstrip()}")
        code = process.wait()
        timed_out = not timer.is_alive()
        timer.cancel()
    seconds = time.time() - start

    # Read the verdict of the testbench
    end = {}
    if (test / "mon_end.txt").exists():
        for line in (test / "mon_end.txt").read_text().splitlines():
            key, _, value = line.partition(" ")
            end[key] = value
    status = end.get("status", "")
    cycles = int(end["cycles"]) if end.get("cycles", "").isdigit() else None
    if timed_out:
        return False, f"timed out after {timeout} s", cycles, seconds
    if status.startswith("FAIL"):
        reason = status[4:].strip()
        shown = [line for line in log.read_text(errors="replace").splitlines()
                 if line.startswith(("%Error", "%Fatal", "[")) and "Verilog $stop" not in line]
        if "stopped before" in reason:
            cycles = None
            if shown:
                reason = shown[0]
        return False, reason, cycles, seconds
    if status != "PASS":
        return False, f"no verdict in mon_end.txt, exit code {code}", cycles, seconds
    if code != 0:
        return False, f"exit code {code}", cycles, seconds
    if str(cycles) != config.get("cycles"):
        reason = f"ended after cycle {cycles}, test.cfg gives {config.get('cycles')}"
        return False, reason, cycles, seconds
    return True, "", cycles, seconds


def check(test):
    """Run the reference model check, return (passed, reason, seconds)."""
    log = test / "check.log"
    if not CHECKER.exists():
        log.write_text(f"{CHECKER} does not exist\n")
        return False, f"check could not run, {CHECKER.relative_to(REPO)} does not exist", 0.0
    start = time.time()
    result = subprocess.run([sys.executable, str(CHECKER), str(test)], cwd=REPO,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                            errors="replace")
    seconds = time.time() - start
    log.write_text(result.stdout)
    printed_pass = any(line.split()[:1] == ["PASS"] for line in result.stdout.splitlines())
    if result.returncode == 0 and printed_pass:
        return True, "", seconds
    return False, f"check.py exit code {result.returncode}, see {log}", seconds


def run_one(binary, test, config, args, index, total):
    if args.quick and stopped.is_set():
        say(f"    {test.name}: not run, an earlier test failed")
        return False, 0.0
    seed = args.seed if args.seed is not None else int(config["seed"])
    say(f"[{index}/{total}] {test.name}: start, seed {seed}, {config.get('cycles')} cycles")
    passed, reason, cycles, seconds = simulate(binary, test, config, seed, args.progress,
                                               args.timeout, args.seed is not None)
    if cycles is None:
        ran = f"stopped after {seconds:.1f} s"
    else:
        speed = (cycles + 1) / max(seconds, 1e-3)
        ran = f"{cycles + 1} cycles in {seconds:.1f} s, {speed:,.0f} cycles/s"

    # Check every run, a failed one too, so its log shows what the model saw
    if passed or not args.quick:
        checked, check_reason, check_seconds = check(test)
        outcome = "PASS" if checked else "FAIL"
    else:
        checked, check_reason, check_seconds = False, "", 0.0
        outcome = "skipped"
    if passed and not checked:
        reason = check_reason
    elif not passed:
        reason = f"{reason}; check {outcome}"
    passed = passed and checked
    if not passed:
        stopped.set()
    verdict = "PASS" if passed else f"FAIL, {reason}"
    say(f"[{index}/{total}] {test.name}: {verdict} ({ran}, check {check_seconds:.1f} s)")
    return passed, seconds


def main():
    parser = argparse.ArgumentParser(
        description=__doc__,
        formatter_class=argparse.RawDescriptionHelpFormatter,
        epilog="THY_RTL_DIR names a folder that stands in for rtl/ (thy_hist.f, the RTL and the "
        "bound checkers are read from it), and THY_BUILD_TAG is added to the build folder's "
        "name, so runs on different RTL copies never share a build. Every run writes sim.log "
        "and check.log into its folder. The exit code is 0 when every test passed, 1 when a "
        "test failed and 3 when a build failed.")
    parser.add_argument("tests", nargs="+",
                        help="test folders (each holding test.cfg), or folders holding them")
    parser.add_argument("--defs",
                        help="a build name (default, small, wide, odd) or macro words such as "
                        "THY_HIST_PENDING=13; without it each folder is built for the build "
                        "its test.cfg names, and a folder naming another build fails")
    parser.add_argument("--build", type=Path, default=REPO / "build" / "hist_tb",
                        help="build folder, one subfolder per parameter set")
    parser.add_argument("--jobs", type=int, default=1, help="simulations run at once")
    parser.add_argument("--seed", type=int,
                        help="seed for every test instead of test.cfg's, for the random "
                        "initial state and the memory's draws")
    parser.add_argument("--progress", type=int, default=100_000,
                        help="progress line every N cycles")
    parser.add_argument("--timeout", type=int, default=7200, help="seconds per simulation")
    parser.add_argument("--dut", action="append", default=[],
                        help="file to build instead of rtl/thy_hist.f and the bound checkers, "
                        "for example a stand-in top; repeat for several files")
    parser.add_argument("--flags", default="", help="extra Verilator flags, space separated")
    parser.add_argument("--rebuild", action="store_true", help="build even when nothing changed")
    parser.add_argument("--out", type=Path,
                        help="run a copy of each folder's stimulus under this folder, so that "
                        "runs on several RTL copies can share the test folders")
    parser.add_argument("--quick", action="store_true",
                        help="stop at the first failing test, skip the model check of a failed "
                        "run and print no progress lines")
    args = parser.parse_args()
    if args.quick:
        args.progress = 0

    tests = find_tests(args.tests)
    if args.out:
        names = [test.name for test in tests]
        if len(set(names)) != len(names):
            sys.exit("--out: two test folders share a name")
        tests = copy_stimulus(tests, args.out)
    fixed = parse_defs(args.defs) if args.defs else None

    # Group the folders by parameter set
    groups = {}
    refused = []
    for test in tests:
        config = read_config(test)
        wanted = config.get("build", "")
        missing = [key for key in ("seed", "cycles") if not config.get(key, "").isdigit()]
        if missing:
            refused.append((test, f"test.cfg gives no {' or '.join(missing)}"))
            continue
        if wanted not in BUILDS and fixed is None:
            refused.append((test, f"test.cfg names build {wanted!r}, give --defs"))
            continue
        if fixed is not None and wanted in BUILDS and build_macros(wanted) != fixed:
            refused.append((test, f"test.cfg names build {wanted}, the testbench is built for "
                                  f"{set_name(fixed)}"))
            continue
        macros = fixed if fixed is not None else build_macros(wanted)
        groups.setdefault(tuple(macros.items()), []).append((test, config))

    total = len(tests)
    index = 0
    results = {}
    build_failed = False
    for test, reason in refused:
        index += 1
        say(f"[{index}/{total}] {test.name}: FAIL, {reason}")
        results[test] = False

    for key, members in groups.items():
        binary = build(dict(key), args.build.resolve(), args.dut, args.flags.split(), args.rebuild)
        if binary is None:
            build_failed = True
            for test, _ in members:
                index += 1
                say(f"[{index}/{total}] {test.name}: FAIL, no build")
                results[test] = False
            if args.quick:
                break
            continue

        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
            futures = {}
            for test, config in members:
                index += 1
                futures[pool.submit(run_one, binary, test, config, args, index, total)] = test
            for future in concurrent.futures.as_completed(futures):
                test = futures[future]
                try:
                    passed, _ = future.result()
                except Exception as error:  # a crash in the runner fails the test, not the batch
                    say(f"    {test.name}: runner error {error!r}")
                    passed = False
                results[test] = passed
        if args.quick and not all(results.values()):
            break

    # Count the folders that a quick stop never reached as failed
    for test in tests:
        results.setdefault(test, False)

    failed = [test for test, passed in results.items() if not passed]
    print(f"\nhist-tb: {len(results) - len(failed)} passed, {len(failed)} failed", flush=True)
    for test in failed:
        print(f"  FAIL {test}", flush=True)
    if build_failed:
        return BUILD_ERROR
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
