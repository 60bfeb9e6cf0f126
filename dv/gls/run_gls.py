#!/usr/bin/env python3
"""Gate-level checks of a synthesized thy_top or thy_coin_top netlist: smoke test, reset from X."""

import argparse
import hashlib
import importlib.util
import os
import re
import resource
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor, TimeoutError as FutureTimeout
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
GENERATOR = REPO / "dv" / "model" / "gen_tests.py"
TB_DIR = REPO / "dv" / "tb"
HARNESS = HERE / "thy_gls_reset.v"
FLOP_MODELS = HERE / "thy_gls_cells.v"
MACRO_DIR = REPO / "dv" / "macros"
SYNTH_RESULTS = REPO / "build" / "synth" / "results" / "asap7" / "thy_top" / "base"
DEFAULT_NETLIST = SYNTH_RESULTS / "1_2_yosys.v"
DEFAULT_PARAMS = "8,32,7,4"
SMOKE = "smoke"
CHECKS = ("smoke", "reset")
HEARTBEAT = 300

ENGINE_TOP = "thy_top"
COIN_TOP = "thy_coin_top"
COIN_GENERATOR = REPO / "dv" / "coin" / "model" / "gen_tests.py"
COIN_RUNNER = REPO / "dv" / "coin" / "tb" / "run_tests.py"
COIN_HARNESS = HERE / "thy_coin_gls_reset.v"
COIN_SHELL = HERE / "thy_coin_gls_top.sv"
COIN_NETLIST_MODULE = "thy_coin_gls_netlist"
COIN_DEFAULT_NETLIST = SYNTH_RESULTS.parents[1] / COIN_TOP / "base" / DEFAULT_NETLIST.name
COIN_DEFAULT_BUILD = "default"
COIN_RTL_TOP = REPO / "rtl" / "coin" / "thy_coin_top.sv"

# Split the C++ of a partition into many units, so two compiler jobs share it
# and no single job grows large
OUTPUT_GROUPS = 24

# Warnings raised by the cell models, not by the testbench
CELL_WAIVERS = ["SPECIFYIGN", "TIMESCALEMOD"]

sys.path.insert(0, str(TB_DIR))
sys.path.insert(0, str(HERE))
import run_tests  # noqa: E402
import split_netlist  # noqa: E402

# Load the coincidence processor runner under its own name, because the
# engine's runner is already imported as run_tests
coin_spec = importlib.util.spec_from_file_location("coin_run_tests", COIN_RUNNER)
coin_runner = importlib.util.module_from_spec(coin_spec)
coin_spec.loader.exec_module(coin_runner)

MODULE = re.compile(r"^\s*(?:module|primitive)\s+(\\\S+|[A-Za-z_][\w$]*)", re.M)
PORT_MISMATCH = re.compile(r"expects \d+ bits?, got \d+|[Pp]adding \d+ high bits|[Pp]ort .* width")
CONNECTION = re.compile(r"^\s*\.(\w+)\s*\(", re.M)


def log(text):
    print(text, flush=True)


def elapsed(start):
    return f"{time.time() - start:.0f} s"


def peak_memory():
    return resource.getrusage(resource.RUSAGE_CHILDREN).ru_maxrss / 1024


def run_logged(command, log_path, label, timeout=None, cwd=None):
    """Run a command into a log file, return its exit code or None after a time-out."""
    log_path.parent.mkdir(parents=True, exist_ok=True)
    start = time.time()
    with open(log_path, "w") as out:
        process = subprocess.Popen(command, stdout=out, stderr=subprocess.STDOUT, cwd=cwd,
                                   start_new_session=True)
        try:
            while True:
                try:
                    return process.wait(timeout=HEARTBEAT)
                except subprocess.TimeoutExpired:
                    if timeout is not None and time.time() - start > timeout:
                        stop(process)
                        return None
                    log(f"{label}: still running after {elapsed(start)}")
        except BaseException:
            stop(process)
            raise


def stop(process):
    # Stop the whole group, because Verilator and make start children of their own
    os.killpg(process.pid, signal.SIGKILL)
    process.wait()


def digest(command, paths):
    value = hashlib.sha256(" ".join(str(word) for word in command).encode())
    for path in paths:
        value.update(Path(path).read_bytes())
    return value.hexdigest()


def up_to_date(stamp, value, outputs):
    return stamp.exists() and stamp.read_text() == value and all(p.exists() for p in outputs)


def defined_modules(paths):
    names = set()
    for path in paths:
        names.update(MODULE.findall(path.read_text(errors="replace")))
    return names


def check_inputs(netlist, flow_home, top=ENGINE_TOP, params=None):
    """Return the cell and macro model files, the cell types used and the problems found."""
    problems = []
    used = set()
    cell_dir = flow_home / "platforms" / "asap7" / "verilog" / "stdcell"
    cells = sorted(cell_dir.glob("*RVT*.v"))
    empty = cell_dir / "empty.v"
    if not cells:
        problems.append(f"no *RVT*.v cell models in {cell_dir}")
    if empty.is_file():
        cells.append(empty)
    else:
        problems.append(f"no {empty}")
    macros = sorted(MACRO_DIR.glob("*.sv"))
    if not macros:
        problems.append(f"no macro models in {MACRO_DIR}")
    if not netlist.is_file() or netlist.stat().st_size == 0:
        problems.append(f"no netlist at {netlist}")
    if problems:
        return cells, macros, used, problems

    # Find a model for every cell and macro the netlist instantiates
    try:
        parsed = split_netlist.Netlist(netlist)
    except ValueError as error:
        return cells, macros, used, [f"cannot read {netlist}: {error}"]
    if parsed.name != top:
        problems.append(f"{netlist} holds {parsed.name}, not {top}")
    if top == COIN_TOP:
        problems += coin_build_problems(parsed, params)
    used = {kind for kind, _, _, _ in parsed.instances} - {"assign"}
    missing = sorted(used - defined_modules(cells + macros))
    if missing:
        problems.append(f"no model for {len(missing)} cell types: {' '.join(missing[:12])}")
    used_macros = sorted(kind for kind in used if kind.startswith("fake"))
    log(f"gls: netlist {netlist}")
    count = sum(kind != "assign" for kind, _, _, _ in parsed.instances)
    log(f"gls: {count} instances of {len(used)} types, macros "
        f"{' '.join(used_macros) if used_macros else 'none'}")
    log(f"gls: cell models {' '.join(path.name for path in cells)} in {cell_dir}")
    log(f"gls: macro models {' '.join(path.name for path in macros)}")
    return cells, macros, used, problems


def coin_build_problems(parsed, build):
    """Compare the stream count of the netlist ports with the build the tests are made for."""
    if build not in coin_runner.BUILDS:
        return [f"unknown coincidence processor build {build}, expected one of "
                f"{' '.join(coin_runner.BUILDS)}"]
    streams = coin_runner.BUILDS[build][0]
    width = parsed.port_width.get("s_axis_tvalid", ("", None))[1]
    found = int(width.strip("[]").split(":")[0]) + 1 if width else 1
    if found != streams:
        return [f"the netlist has {found} streams, build {build} has {streams}"]
    return []


def verilator_cells(cells, used):
    """Swap the library's flop models for thy_gls_cells.v, return the files or a reason."""
    sequential = [path for path in cells if "SEQ" in path.name]
    flops = defined_modules([FLOP_MODELS])
    missing = sorted((used & defined_modules(sequential)) - flops)
    if missing:
        return None, f"no Verilator model in {FLOP_MODELS.name} for {' '.join(missing)}"
    log(f"smoke: {' '.join(sorted(used & flops))} from {FLOP_MODELS.name}, "
        f"not from {' '.join(path.name for path in sequential)}")
    return [path for path in cells if path not in sequential] + [FLOP_MODELS], None


def split(args, netlist, cells, macros, name=None):
    """Repackage the netlist into partitions, return the top file and the partition files."""
    out = args.build / "split"
    tool = HERE / "split_netlist.py"
    value = digest([args.max_cells] + ([name] if name else []), [netlist, tool])
    stamp = out / "split.sha256"
    top = out / f"{name or ENGINE_TOP}.v"
    if up_to_date(stamp, value, [top]):
        parts = sorted(out.glob(f"{split_netlist.PART_PREFIX}*.v"))
        log(f"smoke: partitions in {out} are up to date")
        return top, parts
    stamp.unlink(missing_ok=True)
    for old in out.glob("*.v"):
        old.unlink()

    start = time.time()
    log(f"smoke: splitting the netlist into partitions of at most {args.max_cells} instances")
    parsed = split_netlist.Netlist(netlist)
    outputs = split_netlist.output_pins(cells + macros)
    top, parts = split_netlist.split(parsed, outputs, args.max_cells, out, "clk",
                                     top_name=name)
    stamp.write_text(value)
    log(f"smoke: split in {elapsed(start)}")
    return top, parts


def make(obj, makefile, target, args, label):
    """Compile a Verilated model with two jobs, return a reason or None."""
    command = ["make", "-C", str(obj), "-f", makefile, "-j", "2", f"OPT_FAST=-O{args.opt}",
               f"OPT_SLOW=-O{args.opt}", f"OPT_GLOBAL=-O{args.opt}", target]

    # Drop objects compiled at another or an unknown level. Make does not see
    # the change, and the precompiled header of the old level fails every compile.
    level = obj / "opt_level.txt"
    objects = [path for pattern in ("*.o", "*.gch", "*.a") for path in obj.glob(pattern)]
    if objects and (not level.exists() or level.read_text() != args.opt):
        log(f"{label}: removing {len(objects)} objects of another optimization level")
        for path in objects:
            path.unlink()
    level.write_text(args.opt)

    start = time.time()
    log(f"{label}: compiling with -O{args.opt}")
    code = run_logged(command, obj / "make.log", label, timeout=args.timeout)
    log(f"{label}: compiled in {elapsed(start)}, peak memory so far {peak_memory():.0f} MB")
    if code != 0:
        return f"make exit code {code}, see {obj / 'make.log'}"
    return None


def verilate(command, obj, label, timeout):
    start = time.time()
    code = run_logged(command, obj / "verilate.log", label, timeout=timeout)
    log(f"{label}: verilated in {elapsed(start)}, peak memory so far {peak_memory():.0f} MB")
    if code != 0:
        lines = (obj / "verilate.log").read_text(errors="replace").splitlines()
        for line in [line for line in lines if line.startswith("%")][:12]:
            log(f"{label}:   {line}")
        return f"verilator exit code {code}, see {obj / 'verilate.log'}"
    return None


def build_partition(args, part, cells, macros):
    """Verilate and compile one partition as a library, return its wrapper, library and a reason."""
    name = part.stem
    obj = args.build / "obj" / name
    label = f"smoke: {name}"
    command = [
        "verilator", "--cc", "--timing", "--lib-create", name, "--top-module", name,
        "--verilate-jobs", "1", "--output-groups", str(OUTPUT_GROUPS),
        "--x-initial", "unique", "--x-assign", "unique",
        *[f"-Wno-{warning}" for warning in CELL_WAIVERS], "-Mdir", str(obj),
        str(part), *[str(path) for path in cells + macros],
    ]
    wrapper = obj / f"{name}.sv"
    library = obj / f"lib{name}.a"
    value = digest(command + [args.opt], [part, *cells, *macros])
    stamp = obj / "build.sha256"
    if up_to_date(stamp, value, [wrapper, library]):
        log(f"{label}: library is up to date")
        return wrapper, library, None
    stamp.unlink(missing_ok=True)

    log(f"{label}: verilating")
    reason = verilate(command, obj, label, args.timeout)
    if reason is None:
        reason = make(obj, f"V{name}.mk", f"lib{name}", args, label)
    if reason is None and not library.exists():
        reason = f"no {library}"
    if reason:
        return None, None, reason
    stamp.write_text(value)
    return wrapper, library, None


def build_testbench(args, top, parts, cells, macros, params):
    """Build the testbench around the partitioned netlist, return the binary or a reason."""
    wrappers = []
    libraries = []
    for part in parts:
        wrapper, library, reason = build_partition(args, part, cells, macros)
        if reason:
            return None, reason
        wrappers.append(wrapper)
        libraries.append(library)

    obj = args.build / "obj" / "tb"
    binary = obj / "Vthy_tb"
    defines = ["+define+THY_GLS"]
    defines += [f"+define+THY_{name}={value}" for name, value in params.items()]
    sources = [REPO / "rtl" / "thy_pkg.sv", top, *wrappers]
    sources += [TB_DIR / name for name in run_tests.TB_FILES]
    # Every partition output looks to Verilator as if it depended on every
    # partition input, so the wiring between partitions reads as a loop. Let
    # Verilator settle it by iteration. A true loop still stops the run.
    command = [
        "verilator", "--cc", "--exe", "--main", "--timing", "--assert", "-j", "2",
        "--x-initial", "unique", "--x-assign", "unique", "-Wno-UNOPTFLAT", "--autoflush",
        "--timescale", "1ns/1ps", "--top-module", "thy_tb",
        "-Mdir", str(obj), "-o", "Vthy_tb", *defines,
        *[str(path) for path in sources + libraries],
    ]
    value = digest(command + [args.opt], sources + libraries)
    stamp = obj / "build.sha256"
    if up_to_date(stamp, value, [binary]):
        log("smoke: testbench is up to date")
        return binary, None
    stamp.unlink(missing_ok=True)

    log(f"smoke: verilating the testbench around {len(parts)} partitions")
    reason = verilate(command, obj, "smoke: testbench", args.timeout)
    if reason is None:
        reason = make(obj, "Vthy_tb.mk", "Vthy_tb", args, "smoke: testbench")
    if reason is None and not binary.exists():
        reason = f"no {binary}"
    if reason:
        return None, reason
    stamp.write_text(value)
    return binary, None


def last_progress(sim_log):
    lines = [line for line in sim_log.read_text(errors="replace").splitlines()
             if line.startswith("thy_tb:")] if sim_log.is_file() else []
    return f", last line: {lines[-1]}" if lines else ""


def read_summary(text):
    """Pick the counts the testbench prints at its verdict."""
    records = re.search(r"^thy_tb: (\d+) of (\d+) records seen", text, re.M)
    formula = re.search(r"^thy_tb: port formula checked on (\d+) records", text, re.M)
    snapshots = re.search(r"^thy_tb: counter identity checked on (\d+) snapshots", text, re.M)
    return records, formula, snapshots


def smoke(args, netlist, cells, macros, used):
    """Run the smoke case on the netlist in the testbench, return a reason or None."""
    folder = args.build / "tests" / SMOKE
    models, reason = verilator_cells(cells, used)
    if reason:
        return reason

    # Generate the smoke case with the model
    start = time.time()
    log(f"smoke: generating {SMOKE} at {args.params}")
    command = [sys.executable, str(GENERATOR), SMOKE, "--params", args.params,
               "--out", str(folder), "--cache", str(args.build / "cache")]
    if run_logged(command, args.build / "generate.log", "smoke: generate") != 0:
        return f"test generation failed, see {args.build / 'generate.log'}"
    log(f"smoke: generated in {elapsed(start)}")
    params = run_tests.read_params(folder, {})

    # Build the testbench around the netlist
    start = time.time()
    top, parts = split(args, netlist, cells, macros)
    binary, reason = build_testbench(args, top, parts, models, macros, params)
    log(f"smoke: build took {elapsed(start)}")
    if reason:
        return reason

    # Run from a random initial state
    out_dir = args.build / "smoke"
    log(f"smoke: running {folder} with seed {args.seed}")
    start = time.time()
    with ThreadPoolExecutor(max_workers=1) as pool:
        future = pool.submit(run_tests.run, binary, folder, out_dir, args.seed, args.timeout)
        while True:
            try:
                passed, seconds = future.result(timeout=HEARTBEAT)
                break
            except FutureTimeout:
                progress = last_progress(out_dir / "sim.log")
                log(f"smoke: simulation still running after {elapsed(start)}{progress}")
    log(f"smoke: simulated in {seconds:.0f} s")

    sim_log = out_dir / "sim.log"
    if not sim_log.is_file():
        return f"no {sim_log}"
    text = sim_log.read_text(errors="replace")
    for line in text.splitlines():
        if line.startswith(("thy_tb:", "PASS", "FAIL")):
            log(f"smoke:   {line}")
    if not passed:
        return f"the test failed, see {sim_log}"

    # Confirm the netlist build and that every check ran
    if "gate-level build" not in text:
        return "the simulation did not run the gate-level build"
    records, formula, snapshots = read_summary(text)
    if not records or records.group(1) != records.group(2) or int(records.group(2)) == 0:
        return "the record count is missing or short"
    if not formula or int(formula.group(1)) == 0:
        return "the port formula was not checked"
    if not snapshots or int(snapshots.group(1)) == 0:
        return "the counters were not checked"
    return None


def coin_smoke(args, netlist, cells, macros, used):
    """Run the coin smoke case on the netlist in the coin testbench, return a reason or None."""
    folder = args.build / "tests" / SMOKE
    models, reason = verilator_cells(cells, used)
    if reason:
        return reason

    # Generate the smoke case with the model
    start = time.time()
    log(f"smoke: generating {SMOKE} for build {args.params}")
    command = [sys.executable, str(COIN_GENERATOR), SMOKE, "--build", args.params,
               "--out", str(folder)]
    if run_logged(command, args.build / "generate.log", "smoke: generate") != 0:
        return f"test generation failed, see {args.build / 'generate.log'}"
    log(f"smoke: generated in {elapsed(start)}")

    # Build the partitions as libraries
    start = time.time()
    top, parts = split(args, netlist, cells, macros, name=COIN_NETLIST_MODULE)
    sources = [COIN_SHELL, top]
    for part in parts:
        wrapper, library, reason = build_partition(args, part, models, macros)
        if reason:
            return reason
        sources += [wrapper, library]
    log(f"smoke: partitions took {elapsed(start)}")

    # Build and run the coin testbench on the shell, checked by the model.
    # The wiring between partitions reads as a loop to Verilator, as in the
    # engine's testbench build, so it settles that by iteration.
    start = time.time()
    tb_root = args.build / "obj" / "tb"
    runner_log = args.build / "run_tests.log"
    log(f"smoke: building the testbench and running {folder} with seed {args.seed} "
        f"({runner_log})")
    command = [sys.executable, str(COIN_RUNNER), "--defs", args.params, "--build", str(tb_root),
               "--seed", str(args.seed), "--timeout", str(args.timeout),
               "--flags=-Wno-UNOPTFLAT", *[f"--dut={path}" for path in sources], str(folder)]
    code = run_logged(command, runner_log, "smoke: run_tests", timeout=args.timeout)
    log(f"smoke: testbench built and run in {elapsed(start)}, "
        f"peak memory so far {peak_memory():.0f} MB")
    for line in runner_log.read_text(errors="replace").splitlines():
        if line.strip():
            log(f"smoke:   {line.strip()}")
    sim_log = folder / "sim.log"
    check_log = folder / "check.log"
    for path in (sim_log, check_log):
        if path.is_file():
            for line in path.read_text(errors="replace").splitlines():
                if line.startswith(("thy_coin_tb:", "check ", "  ", "PASS", "FAIL")):
                    log(f"smoke:   {line.rstrip()}")
    if code is None:
        return f"run_tests.py timed out after {args.timeout} s"
    if code != 0:
        return f"run_tests.py exit code {code}, see {runner_log}"

    # Confirm that the testbench was built on the netlist, not the RTL
    build_name = coin_runner.set_name(coin_runner.build_macros(args.params)) + "_dut"
    if os.environ.get("THY_BUILD_TAG"):
        build_name += f"_{os.environ['THY_BUILD_TAG']}"
    build_log = tb_root / build_name / "build.log"
    if not build_log.is_file():
        return f"no {build_log}"
    built = build_log.read_text(errors="replace").splitlines()[0].split()
    if str(top) not in built or str(COIN_SHELL) not in built or str(COIN_RTL_TOP) in built:
        return f"the testbench was not built on the netlist, see {build_log}"

    # Confirm the build and that the run carried traffic
    text = sim_log.read_text(errors="replace") if sim_log.is_file() else ""
    sizes = " ".join(f"{name.removeprefix('THY_COIN_')} {value}" for name, value in
                     coin_runner.build_macros(args.params).items())
    if f"thy_coin_tb: {sizes}" not in text:
        return f"the simulation did not run build {args.params}"
    summary = re.search(r"^thy_coin_tb: \d+ cycles, (\d+) singles taken, (\d+) records", text,
                        re.M)
    if not summary or int(summary.group(1)) == 0 or int(summary.group(2)) == 0:
        return "no single or no record in the run"
    checked = check_log.read_text(errors="replace") if check_log.is_file() else ""
    if not re.search(r"^PASS ", checked, re.M):
        return f"the model check did not pass, see {check_log}"
    return None


def reset(args, netlist, cells, macros, used):
    """Run the reset harness from X in Icarus, return a reason or None."""
    work = args.build / "reset"
    work.mkdir(parents=True, exist_ok=True)
    coin = args.top == COIN_TOP
    harness = COIN_HARNESS if coin else HARNESS
    image = work / f"{harness.stem}.vvp"

    # Connect every port of the netlist
    ports = set(re.findall(r"[A-Za-z_]\w*", split_netlist.Netlist(netlist).header)) - {"module",
                                                                                    args.top}
    connected = set(CONNECTION.findall(harness.read_text()))
    if ports != connected:
        return f"the harness and the netlist ports differ: {' '.join(sorted(ports ^ connected))}"

    # Compile with the harness first, so the netlist takes its timescale
    start = time.time()
    log(f"reset: compiling the netlist in Icarus ({work / 'compile.log'})")
    defines = []
    if coin:
        streams = coin_runner.BUILDS[args.params][0]
        defines = [f"-DTHY_COIN_N_STREAMS={streams}"]
    command = ["iverilog", "-g2012", *defines, "-s", harness.stem, "-o", str(image),
               str(harness), str(netlist), *[str(path) for path in cells + macros]]
    compile_log = work / "compile.log"
    code = run_logged(command, compile_log, "reset: iverilog", timeout=args.timeout)
    text = compile_log.read_text(errors="replace")
    log(f"reset: compiled in {elapsed(start)}, peak memory so far {peak_memory():.0f} MB")
    if code != 0 or not image.is_file():
        for line in text.splitlines()[-10:]:
            log(f"reset:   {line}")
        return f"iverilog exit code {code}, see {compile_log}"
    mismatches = [line for line in text.splitlines() if PORT_MISMATCH.search(line)]
    if mismatches:
        for line in mismatches[:10]:
            log(f"reset:   {line}")
        return "port width mismatch between the harness and the netlist"

    # Simulate from X
    start = time.time()
    log("reset: simulating from X")
    run_log = work / "sim.log"
    code = run_logged(["vvp", "-n", str(image)], run_log, "reset: vvp", timeout=args.timeout)
    log(f"reset: simulated in {elapsed(start)}")
    text = run_log.read_text(errors="replace")
    for line in text.splitlines():
        if line.startswith("reset:"):
            log(line)
    if code is None:
        return f"vvp timed out after {args.timeout} s"
    if code != 0:
        return f"vvp exit code {code}, see {run_log}"
    if "reset: PASS" not in text:
        return f"unknown control outputs or no verdict, see {run_log}"
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", choices=(ENGINE_TOP, COIN_TOP), default=ENGINE_TOP,
                        help="design the netlist holds")
    parser.add_argument("--netlist", type=Path,
                        help="Yosys netlist of the design (default: make synth or make "
                             "synth-coin results under build/synth)")
    parser.add_argument("--build", type=Path, help="work folder (default build/gls or "
                                                   "build/gls_coin)")
    parser.add_argument("--flow-home", type=Path,
                        default=Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow")))
    parser.add_argument("--params",
                        help="build the smoke case is generated for, as the netlist was: "
                             f"{DEFAULT_PARAMS} for thy_top, a build name "
                             f"({COIN_DEFAULT_BUILD} unless given) for thy_coin_top")
    parser.add_argument("--seed", type=int, default=1, help="random initial state seed")
    parser.add_argument("--opt", help="C++ optimization level of the models (default 1, "
                                       "0 for thy_coin_top)")
    parser.add_argument("--max-cells", type=int, default=100_000,
                        help="instances per partition of the netlist")
    parser.add_argument("--timeout", type=int, default=14400, help="seconds per step")
    parser.add_argument("--checks", default=",".join(CHECKS), help="checks to run, comma separated")
    args = parser.parse_args()
    coin = args.top == COIN_TOP
    if args.netlist is None:
        args.netlist = COIN_DEFAULT_NETLIST if coin else DEFAULT_NETLIST
    if args.build is None:
        args.build = REPO / "build" / ("gls_coin" if coin else "gls")
    if args.params is None:
        args.params = COIN_DEFAULT_BUILD if coin else DEFAULT_PARAMS

    # Compile the coin partitions without optimization, because GCC at -O1
    # spends far longer on their largest functions than the short case saves
    if args.opt is None:
        args.opt = "0" if coin else "1"
    signal.signal(signal.SIGTERM, lambda number, frame: sys.exit(128 + number))
    args.build = args.build.resolve()
    args.netlist = args.netlist.resolve()
    checks = [name for name in args.checks.split(",") if name]
    unknown = [name for name in checks if name not in CHECKS]
    if unknown or not checks:
        parser.error(f"unknown checks {' '.join(unknown)}")

    # A missing input fails every check
    start = time.time()
    cells, macros, used, problems = check_inputs(args.netlist, args.flow_home, args.top,
                                                 args.params)
    verdicts = {}
    if problems:
        for problem in problems:
            log(f"gls: ERROR {problem}")
        verdicts = {name: problems[0] for name in checks}
    else:
        log(f"gls: inputs checked in {elapsed(start)}")
        for name in checks:
            start = time.time()
            step = reset
            if name == "smoke":
                step = coin_smoke if coin else smoke
            try:
                verdicts[name] = step(args, args.netlist, cells, macros, used)
            except (OSError, ValueError) as error:
                verdicts[name] = f"{type(error).__name__}: {error}"
            log(f"gls: {name} took {elapsed(start)}")

    # One line per check, naming the block for the coincidence processor
    log("")
    block = "coin " if coin else ""
    for name in checks:
        reason = verdicts[name]
        log(f"gls: {block}{name} {'PASS' if reason is None else 'FAIL, ' + reason}")
    return 0 if all(reason is None for reason in verdicts.values()) else 1


if __name__ == "__main__":
    sys.exit(main())
