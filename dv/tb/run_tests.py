#!/usr/bin/env python3
"""Build the Thyone-PET testbench and run test folders."""

import argparse
import hashlib
import os
import subprocess
import sys
import time
import zlib
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
TB_DIR = REPO / "dv" / "tb"
GENERATOR = REPO / "dv" / "model" / "gen_tests.py"
CASES = REPO / "dv" / "tests" / "cases"
DEFAULTS = {"CH_SIDE": 8, "GRID": 32, "WIN": 7, "DOI_BINS": 4}
BUILDS = {
    "default": "8,32,7,4",
    "small": "6,16,5,1",
    "large": "12,48,9,4",
    "odd": "7,20,9,3",
}
TB_FILES = [
    "thy_tb_pkg.sv",
    "thy_tb_axis_source.sv",
    "thy_tb_axis_sink.sv",
    "thy_tb_apb_master.sv",
    "thy_tb_axi_master.sv",
    "thy_tb_protocol.sv",
    "thy_tb_knn_monitor.sv",
    "thy_tb_bind.sv",
    "thy_tb.sv",
]

BUILD_ERROR = 3


def rtl_files():
    # A mutant run points THY_RTL_DIR at its own copy of rtl/
    rtl = Path(os.environ.get("THY_RTL_DIR", REPO / "rtl"))
    listed = [line.split()[0] for line in (rtl / "thy.f").read_text().splitlines()
              if line.strip() and not line.startswith("#")]
    files = [rtl / Path(name).relative_to("rtl") for name in listed]
    files += sorted((rtl / "chk").glob("*.sv"))
    files += sorted((REPO / "dv" / "macros").glob("*.sv"))
    return files


def read_params(folder, overrides):
    params = dict(DEFAULTS)
    path = folder / "params.txt"
    setup = folder / "setup.txt"
    if not path.exists() and setup.exists():
        # Take the parameters from the PARAM register check of the setup
        for line in setup.read_text().splitlines():
            words = line.split()
            if len(words) == 3 and words[0] == "APBR" and int(words[1], 16) == 0x004 and words[2] != "-":
                value = int(words[2], 16)
                params.update(CH_SIDE=value & 0xF, GRID=(value >> 4) & 0x3F,
                              WIN=(value >> 10) & 0xF, DOI_BINS=(value >> 14) & 0x7)
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.split("#", 1)[0].replace("=", " ").split()
            if len(line) != 2:
                continue
            name = line[0].upper().removeprefix("THY_")
            if name not in params:
                sys.exit(f"{path}: unknown parameter {line[0]}")
            params[name] = int(line[1])
    params.update(overrides)
    return params


def find_tests(paths):
    tests = []
    for path in paths:
        path = Path(path).resolve()
        if (path / "stim.txt").exists():
            tests.append(path)
        elif path.is_dir():
            found = sorted(p.parent for p in path.glob("*/stim.txt"))
            if not found:
                sys.exit(f"{path}: no test folders")
            tests += found
        else:
            sys.exit(f"{path}: not a test folder")
    return tests


def case_names(requested):
    """Return the case names of --tests, every case for "all" or for none given."""
    known = sorted(path.stem for path in CASES.glob("*.py") if not path.stem.startswith("_"))
    names = [name for item in requested for name in item.split(",") if name]
    if not names or names == ["all"]:
        return known
    unknown = [name for name in names if name not in known]
    if unknown:
        sys.exit(f"no case {', '.join(unknown)} in {CASES}")
    return names


def generate(names, params, out, cache):
    """Write the test folders of the named cases and return them."""
    folders = []
    for name in names:
        folder = out / name
        print(f"generate {name} at {params}", flush=True)
        command = [sys.executable, str(GENERATOR), name, "--params", params, "--out", str(folder),
                   "--cache", str(cache)]
        result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        if result.returncode != 0:
            print(result.stdout[-3000:])
            sys.exit(f"generate {name}: FAILED")
        folders.append(folder)
    return folders


def build(params, sources, build_root, rebuild, waivers, flags):
    name = "_".join(f"{k.lower()}{v}" for k, v in params.items())

    # Keep parallel runs on their own RTL copies apart
    tag = os.environ.get("THY_BUILD_TAG")
    if tag:
        name += f"_{tag}"
    obj = build_root / name
    binary = obj / "Vthy_tb"
    defines = [f"+define+THY_{k}={v}" for k, v in params.items()]
    command = [
        "verilator", "--binary", "--timing", "--assert", "-j", "2",
        "--x-initial", "unique", "--x-assign", "unique",
        "--timescale", "1ns/1ps", "--top-module", "thy_tb",
        *[f"-Wno-{w}" for w in waivers], *flags,
        "-Mdir", str(obj), "-o", "Vthy_tb", *defines,
        *[str(f) for f in sources],
    ]

    # Skip the build when nothing changed
    digest = hashlib.sha256(" ".join(command).encode())
    for f in sources:
        digest.update(f.read_bytes())
    stamp = obj / "build.sha256"
    if not rebuild and binary.exists() and stamp.exists() and stamp.read_text() == digest.hexdigest():
        print(f"build {name}: up to date", flush=True)
        return binary

    print(f"build {name}: verilating {len(sources)} files", flush=True)
    obj.mkdir(parents=True, exist_ok=True)
    start = time.time()
    log = obj / "build.log"
    with open(log, "w") as out:
        result = subprocess.run(command, stdout=out, stderr=subprocess.STDOUT)
    if result.returncode != 0:
        print(log.read_text()[-4000:])
        print(f"build {name}: FAILED, see {log}", flush=True)
        return None
    stamp.write_text(digest.hexdigest())
    print(f"build {name}: done in {time.time() - start:.0f} s", flush=True)
    return binary


def run(binary, test, out_dir, seed, timeout):
    out_dir.mkdir(parents=True, exist_ok=True)
    command = [
        str(binary), f"+test={test}", f"+outdir={out_dir}",
        "+verilator+rand+reset+2", f"+verilator+seed+{seed}",
    ]
    log = out_dir / "sim.log"
    start = time.time()
    try:
        with open(log, "w") as out:
            result = subprocess.run(command, stdout=out, stderr=subprocess.STDOUT, timeout=timeout)
        code = result.returncode
    except subprocess.TimeoutExpired:
        code = None
    text = log.read_text(errors="replace")
    passed = code == 0 and any(line.startswith("PASS") for line in text.splitlines())
    if not passed:
        shown = [l for l in text.splitlines() if "ERROR" in l or "protocol" in l or "stopped" in l]
        for line in shown[:12]:
            print(f"    {line}")
        if code is None:
            print(f"    timed out after {timeout} s")
    return passed, time.time() - start


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("tests", nargs="*", help="test folders, or folders holding them")
    parser.add_argument("--tests", dest="cases", action="append", default=[], metavar="CASE",
                        help="generate and run these cases (comma separated, or all)")
    parser.add_argument("--param", action="append", default=[], metavar="NAME=VALUE",
                        help="override a build parameter for every test")
    parser.add_argument("--build", default=str(REPO / "build" / "tb"),
                        help="build folder, or a named parameter set: " + ", ".join(BUILDS))
    parser.add_argument("--build-root", type=Path, default=REPO / "build" / "tb",
                        help="build folder for a named --build")
    parser.add_argument("--out", type=Path, help="write outputs under this folder")
    parser.add_argument("--seed", type=int, help="seed for every test")
    parser.add_argument("--dut", type=Path, nargs="+", help="DUT files instead of the RTL")
    parser.add_argument("--rebuild", action="store_true")
    parser.add_argument("--waive", action="append", default=[], metavar="WARNING",
                        help="turn off one Verilator warning, printed with the build")
    parser.add_argument("--timeout", type=int, default=3600, help="seconds per test")
    parser.add_argument("--flags", default="", help="extra Verilator flags, space separated")
    args = parser.parse_args()

    # A named build fixes the parameters and keeps the default build folder
    named = BUILDS.get(args.build)
    args.build = args.build_root if named else Path(args.build)
    if args.cases or (named and not args.tests):
        if not named:
            parser.error("--tests needs a named --build")
        out = args.out or REPO / "build" / "tests"
        args.tests += [str(folder) for folder in generate(case_names(args.cases), named, out,
                                                        args.build_root.parent / "cache")]
        args.out = None
    if not args.tests:
        parser.error("give test folders, or a named --build")

    overrides = {}
    for item in args.param:
        name, _, value = item.partition("=")
        overrides[name.upper().removeprefix("THY_")] = int(value)

    # Group the tests by parameter set
    tests = find_tests(args.tests)
    groups = {}
    for test in tests:
        key = tuple(sorted(read_params(test, overrides).items()))
        groups.setdefault(key, []).append(test)

    if args.dut:
        dut = [f.resolve() for f in args.dut]
        sources = [REPO / "rtl" / "thy_pkg.sv"] + [f for f in dut if f.name != "thy_pkg.sv"]
    else:
        sources = rtl_files()
    sources += [TB_DIR / f for f in TB_FILES]

    results = []
    done = 0
    build_failed = False
    for key, members in groups.items():
        params = {k: v for k, v in sorted(key, key=lambda kv: list(DEFAULTS).index(kv[0]))}
        if args.waive:
            print(f"build: warnings turned off: {', '.join(args.waive)}", flush=True)
        binary = build(params, sources, args.build.resolve(), args.rebuild, args.waive,
                       args.flags.split())
        if binary is None:
            build_failed = True
        for test in members:
            done += 1
            if binary is None:
                results.append((test, False, 0.0))
                print(f"[{done}/{len(tests)}] {test.name}: FAIL (no build)", flush=True)
                continue
            seed = args.seed if args.seed is not None else zlib.crc32(test.name.encode()) % 1000000 + 1
            out_dir = (args.out / test.name) if args.out else test
            print(f"[{done}/{len(tests)}] {test.name}: seed {seed}", flush=True)
            passed, seconds = run(binary, test, out_dir.resolve(), seed, args.timeout)
            results.append((test, passed, seconds))
            verdict = "PASS" if passed else f"FAIL, see {out_dir / 'sim.log'}"
            print(f"[{done}/{len(tests)}] {test.name}: {verdict} ({seconds:.1f} s)", flush=True)

    failed = [t for t, p, _ in results if not p]
    print(f"\ntests: {len(results) - len(failed)} passed, {len(failed)} failed", flush=True)
    for test in failed:
        print(f"  FAIL {test}")
    if build_failed:
        return BUILD_ERROR
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
