#!/usr/bin/env python3
"""Histogrammer model self-checks."""

import io
import math
import os
import shutil
import sys
import tempfile
import traceback
from contextlib import redirect_stdout

os.environ.setdefault("OPENBLAS_NUM_THREADS", "2")

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import check as checker
import gen_tests
import geometry as floats
import scanner as scanners
import thy_hist_model as model
from thy_hist_model import (ACTIVE, CLEAN, CLEARING, CLOSED, DIRTY, DRAINING, Access,
                            Build, Inputs)

RESULTS = {"passed": 0, "failed": 0}


def log(text):
    print(text, flush=True)


def test(function):
    def run():
        try:
            function()
        except Exception:
            RESULTS["failed"] += 1
            log(f"FAIL {function.__name__}")
            log(traceback.format_exc())
            return
        RESULTS["passed"] += 1
        log(f"pass {function.__name__}")
    run.__name__ = function.__name__
    TESTS.append(run)
    return run


TESTS = []


# Stand-in design
class Emulator:
    """Plays a stimulus folder with fixed memory timing and writes its monitor files, using
    the model for register answers, so that the checker can be exercised without RTL."""

    def __init__(self, folder, burst_cycles=16, drain_cycles=60):
        self.folder = folder
        self.burst_cycles = burst_cycles
        self.drain_cycles = drain_cycles

    def run(self):
        stimulus = checker.read_stimulus(self.folder)
        config = stimulus["config"]
        build = Build.named(config["build"])
        cycles = int(config["cycles"])
        inputs = Inputs(build)
        inputs.presets = stimulus["presets"]
        inputs.errors = stimulus["errors"]
        inputs.read_wait = inputs.write_wait = 10
        inputs.end = cycles
        core = model.Model(build)
        core.begin(inputs, predict=True)
        spans = [(start, start + length - 1) for start, length in sorted(stimulus["resets"])]
        memory = {}
        events = {}
        scheduled = [None, None]
        shown = [None, None]
        pending_lines = []
        takes = []
        bank_lines = []
        accesses = []
        images = []
        records = stimulus["records"]
        record_index = 0
        previous_take = None
        commands = list(stimulus["apb"])
        command_index = 0
        apb_free = 0
        current = None
        frames = set(stimulus["frames"])

        def in_reset(cycle):
            return any(start <= cycle <= end for start, end in spans)

        def first_after(cycle):
            return any(cycle == end + 1 for _, end in spans)

        for cycle in range(cycles + 1):
            resetting = in_reset(cycle)
            after = first_after(cycle)
            if resetting:
                scheduled = [None, None]
                events = {key: value for key, value in events.items() if key < cycle}

            # Bank changes: timing events and the model's own changes of the cycle before
            lines = list(pending_lines)
            pending_lines = []
            for bank, state in events.pop(cycle, []):
                if state == CLOSED:
                    frame = core.frames[bank]
                    size = frame.geometry.size
                    base = frame.geometry.bases[bank]
                    for word, counts in frame.lanes().items():
                        data = memory.get(word, 0)
                        for lane, count in counts.items():
                            shift = lane * build.bin_w
                            value = min(((data >> shift) & build.bin_max) + count, build.bin_max)
                            data = (data & ~(build.bin_max << shift)) | value << shift
                        memory[word] = data
                    image = checker.ImageList(sorted((word << 4, data) for word, data
                                                     in memory.items()
                                                     if base >> 4 <= word < (base + size) >> 4))
                    image.words = len(image)
                    inputs.images[(cycle, bank)] = image
                    images.append((cycle, bank, image))
                if state == CLEAN:
                    info = core.clear_info[bank]
                    for address in range(info["base"], info["base"] + info["size"], 16):
                        memory[address >> 4] = inputs.presets.get(address, 0)
                lines.append((bank, state))
                scheduled[bank] = None
            for bank, state in lines:
                shown[bank] = state
                bank_lines.append((cycle, bank, state))

            # Source
            take = None
            if record_index < len(records) and not resetting and not after:
                earliest, gap, word = records[record_index]
                offered = max(earliest, previous_take + 1 + gap if previous_take is not None
                              else 0)
                if cycle >= offered and not core.pending:
                    take = word
                    takes.append((cycle, word))
                    previous_take = cycle
                    record_index += 1

            # APB master
            write = sampled = None
            completed = False
            if current is not None and current.get("done") == cycle:
                completed = True
                access = current["access"]
                if access.write:
                    write = access
                accesses.append(access)
                apb_free = cycle + 1
                command = current["command"]
                if command[0] == "P" and (access.rdata & command[3]) != command[4]:
                    if cycle - current["first"] > command[5]:
                        raise AssertionError(f"poll of apb line {command_index + 1} timed out")
                    current = {"command": command, "first": current["first"]}
                else:
                    current = None
                    command_index += 1
            if current is None and command_index < len(commands):
                current = {"command": commands[command_index], "first": None}
            if current is not None and "access" not in current:
                command = current["command"]
                setup = max(command[1], apb_free)
                if (cycle >= setup and not resetting and not in_reset(cycle + 1)
                        and not first_after(cycle + 1)):
                    access = Access(cycle + 1, command[0] == "W", command[2],
                                    data=command[3] if command[0] == "W" else 0)
                    current["access"] = access
                    current["done"] = cycle + 1
                    if current["first"] is None:
                        current["first"] = cycle
                    if not access.write:
                        sampled = access

            core.step(cycle, resetting, after, lines, take, cycle in frames, write, sampled,
                      None, completed)

            # Schedule the timing-decided changes
            for bank in (0, 1):
                state = core.bank[bank]
                if state != shown[bank] and state not in (CLEAN, CLOSED) or (
                        state in (CLEAN, CLOSED) and state != shown[bank]
                        and scheduled[bank] is None):
                    pending_lines.append((bank, state))
                if scheduled[bank] is not None or resetting:
                    continue
                if state == CLEARING and shown[bank] == CLEARING:
                    bursts = core.clear_info[bank]["size"] // model.CLEAR_BYTES
                    start = cycle + 1
                    other = scheduled[1 - bank]
                    if bank == 1 and core.bank[0] == CLEARING:
                        start = max(start, (other or cycle) + 1)
                    when = start + bursts * self.burst_cycles
                    events.setdefault(when, []).append((bank, CLEAN))
                    scheduled[bank] = when
                elif state == DRAINING and shown[bank] == DRAINING:
                    frame = core.frames[bank]
                    last = frame.cycles[-1] if frame.cycles else cycle
                    when = max(cycle + self.drain_cycles // 2, last + self.drain_cycles)
                    events.setdefault(when, []).append((bank, CLOSED))
                    scheduled[bank] = when

        # Monitor files
        def put(name, lines):
            with open(os.path.join(self.folder, name), "w") as handle:
                handle.write("".join(line + "\n" for line in lines))

        put("mon_reset.txt", [f"{s} {e}" for s, e in spans])
        put("mon_take.txt", [f"{c} {w:064x}" for c, w in takes])
        put("mon_frame.txt", [str(c) for c in sorted(frames)])
        put("mon_apb.txt", [f"{a.cycle} {'W' if a.write else 'R'} {a.address:03x} "
                            f"{(a.data if a.write else a.rdata):08x} {a.pslverr}"
                            for a in accesses])
        put("mon_bank.txt", [f"{c} {b} {s}" for c, b, s in bank_lines])
        image_lines = []
        for cycle, bank, image in images:
            image_lines.append(f"close {cycle} {bank} {len(image)}")
            image_lines += [f"{a:010x} {d:032x}" for a, d in image]
        put("mon_image.txt", image_lines)
        put("mon_stray.txt", [])
        put("mon_irq.txt", [])
        put("mon_end.txt", [f"cycles {cycles}", "status PASS", "read_wait 10",
                            "write_wait 10"])
        return core.run


def generate(name, build_name, folder):
    with redirect_stdout(io.StringIO()):
        return gen_tests.generate(name, Build.named(build_name), None, folder)


def check_folder(folder):
    output = io.StringIO()
    with redirect_stdout(output):
        try:
            passed = checker.check(folder)
        except (checker.FolderError, model.ModelError) as error:
            print(f"FAIL {error}")
            passed = False
    return passed, output.getvalue()


def emulated(name, build_name):
    folder = tempfile.mkdtemp(prefix=f"hist_{name}_")
    generate(name, build_name, folder)
    run = Emulator(folder).run()
    if run.failures:
        raise AssertionError(f"the emulator's own run fails: {run.failures[:3]}")
    return folder


# Geometry
@test
def package_constants():
    assert model.ATAN == model.PKG["ATAN_TABLE"], "rotation angles differ from the package"
    assert model.REG["CTRL"] == 0x008 and model.REG["BANK_SIZE_HI"] == 0x0E4
    assert model.PKG["CAUSES"] == len(model.CAUSES)
    assert model.PKG["GLOBAL_COUNTERS"] == len(model.GLOBAL_COUNTERS)
    assert abs(model.GAIN - 1.6467602) < 1e-7


@test
def cordic_against_atan2():
    rng = np.random.default_rng(5)
    dx = rng.integers(-400000, 400000, 20000)
    dy = rng.integers(0, 400000, 20000)
    px = rng.integers(-200000, 200000, 20000)
    py = rng.integers(-200000, 200000, 20000)
    keep = (dx != 0) | (dy != 0)
    dx, dy, px, py = dx[keep], dy[keep], px[keep], py[keep]
    phi, length, t1, s = model.cordic(dx, dy, px, py)
    angle = np.arctan2(dy, dx)
    error = np.abs(phi * math.pi / 2 ** 27 - angle)
    long = np.hypot(dx, dy) > 20000
    assert error[long].max() < 5e-6, f"angle error {error[long].max()}"
    assert error.max() < 1e-4, f"angle error {error.max()}"
    gain = model.GAIN * 64
    assert np.abs(length - np.hypot(dx, dy) * gain).max() < 64
    exact_s = (py * np.cos(angle) - px * np.sin(angle)) * gain
    exact_t = (px * np.cos(angle) + py * np.sin(angle)) * gain
    assert np.abs(s - exact_s).max() < 256, f"s error {np.abs(s - exact_s).max()}"
    assert np.abs(t1 - exact_t).max() < 256


def default_geometry(build_name="default", layout=None):
    build = Build.named(build_name)
    layout = layout or scanners.Layout()
    values, table, planes, _ = scanners.registers(layout, build.rings_max)
    return floats.configured_geometry(values, table, planes, build), layout


def side(pos_x=6554, pos_y=6554, doi=16):
    return (pos_x, pos_y, doi, 8176)


@test
def reject_causes_in_order():
    geometry, layout = default_geometry()
    word = model.record_word
    records = [
        word(1, 0, 12, 0, 1, side(), side()),
        word(1, 3, 3, 0, 0, side(), side()),
        word(1, 0, 50, 0, 0, side(), side()),
        word(1, 0, 0, 0, 0, side(), side()),
        word(1, 0, 12, 0, 0, side(), side()),
        word(1, 0, 1, 0, 0, side(0), side(13107)),
        word(1, 0, 12, 60000, 0, side(), side()),
    ]
    result = geometry.bins(records, (1, 0))
    causes = [int(c) for c in result["cause"]]
    assert causes[0] == 1, causes
    assert causes[1] == 2 and causes[2] == 2 and causes[3] == 2, causes
    assert causes[4] == 0, causes
    assert causes[6] == 7, f"a DT of 60000 LSB should leave the TOF range: {causes}"

    # Equal points: two modules placed on one another
    values, table, planes, _ = scanners.registers(layout, 128)
    table = [(0, table[0][1]), (1, table[0][1])]
    values["MODULE_ENABLE_LO"] = 3
    same = floats.configured_geometry(values, table, planes, Build.named("default"))
    result = same.bins([word(1, 0, 1, 0, 0, side(), side())])
    assert int(result["cause"][0]) == 3


@test
def fold_and_angle_edges():
    geometry, _ = default_geometry()
    # Modules 0 and 12 face each other along x, so dy is zero near the middle of the face
    word = model.record_word
    forward = word(1, 12, 0, 10, 0, side(6554), side(13107 - 6554))
    result = geometry.bins([forward])
    assert int(result["cause"][0]) == 0
    assert int(result["angle"][0]) in (0, 383), int(result["angle"][0])
    backward = word(1, 0, 12, -10, 0, side(13107 - 6554), side(6554))
    again = geometry.bins([backward])
    for name in ("angle", "radial", "plane", "tof"):
        assert int(result[name][0]) == int(again[name][0]), name


@test
def accuracy_target():
    geometry, layout = default_geometry()
    from source import Source
    words = Source(layout.scanner, np.random.default_rng(3)).records(20000)
    binned, same, worst = floats.compare(geometry, words)
    log(f"  accuracy: {same} of {binned} identical, largest differences {worst}")
    assert same >= 0.999 * binned
    assert max(worst.values()) <= 1


@test
def plane_table_of_default_layout():
    layout = scanners.Layout()
    seen = set()
    for r1 in range(layout.rings):
        for r2 in range(layout.rings):
            plane = layout.offsets[r2 - r1] + r1 + r2
            assert 0 <= plane < layout.planes
            seen.add(plane)
    assert len(seen) == layout.planes, (len(seen), layout.planes)


# Control rules
def control(build_name="small"):
    build = Build.named(build_name)
    core = model.Model(build)
    inputs = Inputs(build)
    core.begin(inputs)
    core.step(0, True, False, [], None, False, None, None, None)
    core.step(8, False, True, [], None, False, None, None, None)
    return core


def write(core, cycle, name, data, pslverr=0):
    access = Access(cycle, True, model.REG[name], data=data, pslverr=pslverr)
    core.step(cycle, False, False, [], None, False, access, None, None, True)
    return access


@test
def joint_rules_refuse_enable():
    core = control()
    write(core, 20, "BANK0_BASE_LO", 0x1800)
    write(core, 22, "BANK_SIZE_LO", 0x1000)
    write(core, 24, "BANK1_BASE_LO", 0x2000)
    write(core, 26, "KIND_STRIDE", 3)
    write(core, 28, "CTRL", 1, pslverr=1)
    assert not core.run.failures, core.run.failures
    bits = core.refusal >> 16
    assert bits == 0b1111, bin(bits)
    write(core, 30, "CLEAR", 1, pslverr=1)
    write(core, 32, "BANK0_BASE_LO", 0x1000)
    write(core, 34, "BANK_SIZE_LO", 0x2000)
    write(core, 36, "CLEAR", 1, pslverr=1)
    write(core, 38, "BANK1_BASE_LO", 0x3000)
    write(core, 40, "CLEAR", 3)
    assert core.bank == [CLEARING, CLEARING]
    write(core, 42, "ANGLES", 0x400, pslverr=1)
    write(core, 44, "RINGS", 17, pslverr=1)
    assert not core.run.failures, core.run.failures


@test
def swap_rules():
    core = control()
    core.bank = [CLEAN, DIRTY]
    core.regs.update(BANK0_BASE_LO=0x1000, BANK1_BASE_LO=0x3000, BANK_SIZE_LO=0x1000)
    core.geometry = model.Geometry(core.regs, core.modules, core.planes, core.build)
    write(core, 20, "CTRL", 1)
    assert core.bank == [ACTIVE, DIRTY]
    core.step(30, False, False, [], None, True, None, None, None)
    assert core.pending
    core.step(31, False, False, [], None, True, None, None, None)
    assert core.counters["OVERRUNS"] == 1
    write(core, 40, "CTRL", 0)
    assert core.counters["SWAP_CANCELLED"] == 1 and core.held == 10
    assert core.bank == [DRAINING, DIRTY]
    core.step(41, False, False, [], None, True, None, None, None)
    assert core.counters["SWAP_IGNORED"] == 1
    assert not core.run.failures, core.run.failures


# Whole folders through the stand-in design
@test
def smoke_through_emulator():
    folder = emulated("smoke", "small")
    passed, output = check_folder(folder)
    assert passed, output
    shutil.rmtree(folder)


@test
def checker_sees_a_wrong_image():
    folder = emulated("smoke", "small")
    path = os.path.join(folder, "mon_image.txt")
    lines = open(path).read().splitlines()
    for index, line in enumerate(lines):
        words = line.split()
        if len(words) == 2 and int(words[1], 16):
            lines[index] = f"{words[0]} {int(words[1], 16) + 1:032x}"
            break
    open(path, "w").write("\n".join(lines) + "\n")
    passed, output = check_folder(folder)
    assert not passed and "words differ" in output, output
    shutil.rmtree(folder)


@test
def checker_sees_a_wrong_pslverr():
    folder = emulated("smoke", "small")
    path = os.path.join(folder, "mon_apb.txt")
    lines = open(path).read().splitlines()
    for index, line in enumerate(lines):
        words = line.split()
        if words[1] == "W" and words[2] == "008":
            words[4] = "1" if words[4] == "0" else "0"
            lines[index] = " ".join(words)
            break
    open(path, "w").write("\n".join(lines) + "\n")
    passed, output = check_folder(folder)
    assert not passed and "pslverr" in output, output
    shutil.rmtree(folder)


@test
def checker_needs_the_waits():
    folder = emulated("smoke", "small")
    path = os.path.join(folder, "mon_end.txt")
    text = open(path).read()
    open(path, "w").write(text.replace("read_wait 10\n", ""))
    passed, output = check_folder(folder)
    assert not passed and "read_wait" in output, output
    shutil.rmtree(folder)


CASE_BUILDS = []


@test
def every_case_generates():
    failed = []
    for name in gen_tests.case_names():
        case = gen_tests.load_case(name)
        for build_name in getattr(case, "BUILDS", model.BUILDS)[:1]:
            folder = tempfile.mkdtemp(prefix=f"hist_{name}_")
            try:
                generate(name, build_name, folder)
                CASE_BUILDS.append((name, build_name, folder))
            except Exception as error:
                failed.append(f"{name} {build_name}: {error}")
    assert not failed, failed


@test
def cases_through_emulator():
    failed = []
    for name, build_name, folder in CASE_BUILDS:
        case = gen_tests.load_case(name)
        if not getattr(case, "EMULATE", True):
            continue
        try:
            run = Emulator(folder).run()
            if run.failures:
                failed.append(f"{name} {build_name}: emulator {run.failures[:2]}")
                continue
            passed, output = check_folder(folder)
            if not passed:
                failed.append(f"{name} {build_name}: " + " | ".join(output.splitlines()[-4:]))
        except Exception as error:
            failed.append(f"{name} {build_name}: {type(error).__name__} {error}")
        finally:
            shutil.rmtree(folder, ignore_errors=True)
    assert not failed, "\n".join(failed)


def main():
    only = sys.argv[1:]
    for function in TESTS:
        if only and function.__name__ not in only:
            continue
        function()
    log(f"hist-model: {RESULTS['passed']} passed, {RESULTS['failed']} failed")
    sys.exit(1 if RESULTS["failed"] else 0)


if __name__ == "__main__":
    main()
