#!/usr/bin/env python3
"""Histogrammer test generator."""

import argparse
import importlib.util
import os
import sys
import time

# Cap BLAS threads because other jobs share the machine
os.environ.setdefault("OPENBLAS_NUM_THREADS", "2")
os.environ.setdefault("OMP_NUM_THREADS", "2")

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
REPO = os.path.normpath(os.path.join(HERE, "..", "..", ".."))
CASES = os.path.join(REPO, "dv", "tests", "cases", "hist")
sys.path.insert(0, HERE)
sys.path.append(CASES)

import scanner as scanners
import source as sources
import thy_hist_model as model
from geometry import configured_geometry
from thy_hist_model import CLEAN, CLOSED, MASK32, REG, Build

POWER_ON = 8
WATCHDOG = 20000
MEMORY_KEYS = ("seed", "read_latency", "write_latency", "aw_ready", "w_ready", "ar_ready",
               "r_valid", "b_valid", "out_of_order")


def log(text):
    print(text, flush=True)


class CaseError(Exception):
    pass


def small_layout(build, tof_bins=2, angles=16, radial=16, kinds=2):
    """Return the layout of most cases: the default scanner at coarse bins, a bank of a few
    tens of kilobytes."""
    return scanners.Layout(angles=angles, radial=radial, radial_mm=24.0, ring_mm=25.6,
                           span=3, tof_bins=tof_bins, tof_mm=200.0, kinds=kinds,
                           bin_bytes=build.bin_bytes)


class Test:
    """Builder for one test folder."""

    def __init__(self, name, build, seed):
        self.name = name
        self.build = build
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.records = []
        self.commands = []
        self.frames = []
        self.resets = [(0, POWER_ON)]
        self.memory = {"seed": seed & 0x7FFFFFFF or 1, "read_latency": (10, 10),
                       "write_latency": (10, 10), "aw_ready": 1.0, "w_ready": 1.0,
                       "ar_ready": 1.0, "r_valid": 1.0, "b_valid": 1.0, "out_of_order": 1}
        self.errors = []
        self.presets = {}
        self.strays = []
        self.cycles = None
        self.watchdog = WATCHDOG
        self.notes = []
        self.apb_free = POWER_ON
        self.regs = model.reset_config()
        self.ctrl = (0, 0, 0, 0)
        self.modules = [None] * 64
        self.planes = [None] * build.plane_entries
        self.layout = None
        self.scanner = scanners.Scanner()
        self.traffic_end = 0
        self.traffic_slack = 0

    # APB
    def _access(self, cycle):
        setup = max(int(cycle), self.apb_free)
        done = setup + 1
        self.apb_free = done + 1
        return done

    def write(self, cycle, register, data, strb=0xF, pprot=0):
        """Queue a write and return its planned completion cycle."""
        address = REG[register] if isinstance(register, str) else register
        self.commands.append(("W", int(cycle), address, int(data) & MASK32, strb, pprot))
        return self._access(cycle)

    def read(self, cycle, register, pprot=0):
        address = REG[register] if isinstance(register, str) else register
        self.commands.append(("R", int(cycle), address, pprot))
        return self._access(cycle)

    def poll(self, cycle, register, mask, value, limit, wait=True):
        """Queue a poll. With ``wait`` later accesses are planned past its limit, so their
        cycles hold whatever the poll takes."""
        address = REG[register] if isinstance(register, str) else register
        limit = int(limit)
        self.commands.append(("P", int(cycle), address, mask, value, limit))
        setup = max(int(cycle), self.apb_free)
        if wait is True:
            wait = limit
        self.apb_free = setup + min(int(wait), limit) + 2
        return self.apb_free

    # Configuration
    def set(self, cycle, register, value):
        """Write a configuration register and remember it for the plan."""
        done = self.write(cycle, register, value)
        if register in model.CONFIG:
            self.regs[register] = value & ((1 << model.CONFIG[register]) - 1)
        return done

    def module(self, cycle, index, entry):
        self.write(cycle, "MODULE_SELECT", index)
        for name in ("MODULE_ORIGIN_X", "MODULE_ORIGIN_Y", "MODULE_AXIS", "MODULE_DEPTH",
                     "MODULE_AXIAL"):
            self.write(cycle, name, entry[name])
        self.modules[index] = entry
        return self.write(cycle, "MODULE_WRITE", 0)

    def plane(self, cycle, entry, data):
        self.write(cycle, "PLANE_SELECT", entry)
        self.planes[entry] = (model.signed(data, 16), bool(data >> 31 & 1))
        return self.write(cycle, "PLANE_DATA", data)

    def configure(self, cycle=POWER_ON + 2, layout=None, modules=None, bases=None, omit=(),
                  **overrides):
        """Write the module table, the plane table and every configuration register not omitted."""
        self.layout = layout or small_layout(self.build)
        bases = bases or (0x10_0000_0000, 0x20_0000_0000)
        values, table, planes, size = scanners.registers(self.layout, self.build.rings_max,
                                                          bases, modules)
        values.update(overrides)
        for name in omit:
            del values[name]
        self.read(cycle, "ID")
        self.read(cycle, "PARAM")
        for index, entry in table:
            self.module(cycle, index, entry)
        for entry, data in planes:
            self.plane(cycle, entry, data)
        done = cycle
        for name, value in values.items():
            done = self.set(cycle, name, value)
        return done

    def geometry(self, regs=None):
        """Return the geometry of the planned configuration, or of other register values."""
        table = [(index, entry) for index, entry in enumerate(self.modules) if entry is not None]
        planes = [(entry, (value[0] & 0xFFFF) | value[1] << 31)
                  for entry, value in enumerate(self.planes) if value is not None]
        return configured_geometry(regs or self.regs, table, planes, self.build)

    def base(self, bank):
        return self.regs[f"BANK{bank}_BASE_LO"] | self.regs[f"BANK{bank}_BASE_HI"] << 32

    def size(self):
        return self.regs["BANK_SIZE_LO"] | self.regs["BANK_SIZE_HI"] << 32

    # Memory timing estimates
    def clear_cycles(self, loaded=False):
        """Return a generous limit for clearing one bank."""
        memory = self.memory
        bursts = max(1, self.size() // model.CLEAR_BYTES)
        slowest = memory["write_latency"][1] / min(memory["b_valid"], 1.0)
        per_burst = max((24 if loaded else 16) / memory["w_ready"], (slowest + 16) / 8)
        return int(bursts * per_burst * 1.25 / min(memory["aw_ready"], 1.0)) + int(slowest) + 300

    def drain_cycles(self):
        memory = self.memory
        read = memory["read_latency"][1] / memory["r_valid"] + 8 / memory["ar_ready"]
        write = memory["write_latency"][1] / memory["b_valid"] + 8 / memory["w_ready"]
        return self.build.drain_bound(int(read), int(write))

    # Control
    def ctrl_word(self, enable, bank, prompt, delayed, swap=0, snapshot=0):
        return enable | bank << 1 | prompt << 2 | delayed << 3 | swap << 4 | snapshot << 5

    def enable(self, cycle, bank=0, prompt=1, delayed=1, snapshot=0):
        self.ctrl = (1, bank, prompt, delayed)
        return self.write(cycle, "CTRL", self.ctrl_word(1, bank, prompt, delayed, 0, snapshot))

    def disable(self, cycle, snapshot=0, swap=0):
        _, bank, prompt, delayed = self.ctrl
        self.ctrl = (0, bank, prompt, delayed)
        return self.write(cycle, "CTRL", self.ctrl_word(0, bank, prompt, delayed, swap, snapshot))

    def swap(self, cycle, snapshot=0):
        enable, bank, prompt, delayed = self.ctrl
        return self.write(cycle, "CTRL", self.ctrl_word(enable, bank, prompt, delayed, 1,
                                                        snapshot))

    def snapshot(self, cycle):
        enable, bank, prompt, delayed = self.ctrl
        return self.write(cycle, "CTRL", self.ctrl_word(enable, bank, prompt, delayed, 0, 1))

    def clear(self, cycle, banks=(0, 1)):
        return self.write(cycle, "CLEAR", sum(1 << bank for bank in banks))

    def wait_state(self, cycle, bank, state, limit, wait=True):
        shift = 4 + 4 * bank
        return self.poll(cycle, "STATUS", 7 << shift, state << shift, limit, wait)

    def wait_clean(self, cycle, banks=(0, 1), loaded=False, wait=True):
        limit = self.clear_cycles(loaded) * len(banks)
        mask = sum(7 << (4 + 4 * bank) for bank in banks)
        value = sum(CLEAN << (4 + 4 * bank) for bank in banks)
        if wait is True:
            wait = int(limit * 0.85)
        return self.poll(cycle, "STATUS", mask, value, limit, wait)

    def drain_plan(self):
        """Return the cycles a case plans for a drain, far below the bound."""
        memory = self.memory
        return 3000 + 8 * (memory["read_latency"][1] + memory["write_latency"][1])

    def wait_closed(self, cycle, bank, wait=None):
        wait = self.drain_plan() if wait is None else wait
        return self.wait_state(cycle, bank, CLOSED, self.drain_cycles() + 1000, wait)

    def wait_idle(self, cycle, wait=None):
        wait = self.drain_plan() if wait is None else wait
        return self.poll(cycle, "STATUS", 1, 1, self.drain_cycles() + 1000, wait)

    def read_counters(self, cycle, banks=(0, 1)):
        done = cycle
        for name in model.GLOBAL_COUNTERS:
            done = self.read(cycle, model.counter_address(name))
        for bank in banks:
            for name in model.FRAME_COUNTERS:
                done = self.read(cycle, model.counter_address(name, bank))
        return done

    def start(self, cycle=POWER_ON + 2, bank=0, layout=None, prompt=1, delayed=1, **overrides):
        """Configure, clear both banks, wait and enable; return a cycle for traffic."""
        done = self.configure(cycle, layout, **overrides)
        self.clear(done)
        done = self.wait_clean(done)
        return self.enable(done, bank, prompt, delayed) + 2

    def close_frame(self, cycle, bank, wait=None):
        """Disable, wait for the bank to close and read every counter back."""
        self.disable(cycle)
        self.wait_closed(cycle, bank, wait)
        self.snapshot(0)
        self.read(0, "STATUS")
        return self.read_counters(0)

    def finish(self, margin=400):
        """End the run after the last planned access and the planned end of the traffic."""
        self.cycles = max(self.apb_free, self.traffic_end) + margin

        # Allow the idle time that a low estimate of the traffic rate leaves
        self.watchdog = max(self.watchdog, self.traffic_slack + 5000)

    # Stimulus
    def record(self, cycle, word, gap=0):
        self.records.append((int(cycle), int(gap), int(word)))

    def random_rate(self):
        """Return a low estimate of the records per cycle on random words."""
        memory = self.memory
        trip = memory["read_latency"][1] + memory["write_latency"][1] + 30
        ready = min(memory[key] for key in ("aw_ready", "w_ready", "ar_ready", "r_valid",
                                            "b_valid"))
        return min(0.5, 0.7 * self.build.pending / trip * ready)

    def traffic(self, cycle, words, gaps=(0, 0), rate=None):
        """Offer ``words`` from ``cycle`` with random gaps and return the cycle by which they
        should all be taken, at ``rate`` records per cycle on random words by default."""
        rate = self.random_rate() if rate is None else rate
        cycle = int(cycle)
        offered = cycle
        for index, word in enumerate(words):
            gap = int(self.rng.integers(gaps[0], gaps[1] + 1))
            self.record(cycle if index == 0 else 0, word, gap)
            offered += gap + 1
        planned = max(offered, cycle + int(len(words) / rate))
        self.traffic_end = max(self.traffic_end, planned)
        self.traffic_slack = max(self.traffic_slack, planned - offered)
        return planned

    def frame(self, cycle):
        self.frames.append(int(cycle))

    def reset(self, cycle, length):
        self.resets.append((int(cycle), int(length)))
        self.apb_free = max(self.apb_free, cycle + length)
        self.regs = model.reset_config()
        self.ctrl = (0, 0, 0, 0)
        self.planes = [None] * self.build.plane_entries

    def source(self, count, delayed=0.1, origins=None, seed=None):
        rng = np.random.default_rng(self.seed if seed is None else seed)
        return sources.Source(self.scanner, rng).records(count, origins, delayed)

    def binned_words(self, count, delayed=0.1, origins=None):
        """Return ``count`` source records that bin under the planned configuration."""
        geometry = self.geometry()
        words = []
        attempt = 0
        while len(words) < count:
            batch = self.source(2 * (count - len(words)) + 16, delayed, origins,
                                self.seed + 7919 * attempt)
            result = geometry.bins(batch)
            words += [word for word, cause in zip(batch, result["cause"]) if cause == 0]
            attempt += 1
        return words[:count]

    def candidates(self, count, modules=None, dt_range=60, kinds=(0, 1), seed=None):
        """Return ``count`` records with random modules, positions, DOI, DT and kind."""
        rng = np.random.default_rng(self.seed * 31 + 7 if seed is None else seed)
        modules = np.array(range(self.scanner.modules) if modules is None else modules)
        first = rng.choice(modules, count)
        second = rng.choice(modules, count)
        position = rng.integers(0, 13108, (count, 4))
        doi = rng.integers(0, 64, (count, 2))
        dt = rng.integers(-dt_range, dt_range + 1, count)
        kind = rng.choice(np.array(kinds), count)
        words = []
        for i in range(count):
            words.append(model.record_word(
                1000 + 37 * i, int(first[i]), int(second[i]), int(dt[i]), int(kind[i]),
                (int(position[i, 0]), int(position[i, 1]), int(doi[i, 0]), 8176),
                (int(position[i, 2]), int(position[i, 3]), int(doi[i, 1]), 8176)))
        return words

    def pick(self, words, predicate, count=1, kinds=(1, 1)):
        """Return up to ``count`` of ``words`` whose bins satisfy ``predicate(result)``, a
        mask over the geometry's result arrays."""
        result = self.geometry().bins(words, kinds)
        chosen = np.flatnonzero(predicate(result))[:count]
        return [words[i] for i in chosen]

    def enable_word(self, cycle):
        """Write the enable word again with the planned CTRL fields."""
        enable, bank, prompt, delayed = self.ctrl
        return self.write(cycle, "CTRL", self.ctrl_word(enable, bank, prompt, delayed))

    def end(self, cycles):
        self.cycles = int(cycles)

    def note(self, text):
        self.notes.append(text)

    # Files
    def write_folder(self, out):
        os.makedirs(out, exist_ok=True)
        for name in os.listdir(out):
            if name.startswith("mon_") or name.endswith(".txt") or name.endswith(".cfg"):
                os.remove(os.path.join(out, name))

        def put(name, lines):
            with open(os.path.join(out, name), "w") as handle:
                handle.write("\n".join(lines) + "\n")

        put("test.cfg", [f"name = {self.name}", f"build = {self.build.name}",
                         f"seed = {self.seed}", f"cycles = {self.cycles}",
                         f"watchdog = {self.watchdog}"])
        put("reset.txt", ["# start length"] + [f"{s} {n}" for s, n in sorted(self.resets)])
        put("records.txt", ["# cycle gap tdata"]
            + [f"{c} {g} {w:064x}" for c, g, w in self.records])
        put("frame.txt", ["# cycle"] + [str(c) for c in sorted(self.frames)])
        lines = ["# cycle W addr data strb pprot, cycle R addr pprot, "
                 "cycle P addr mask value maxcycles"]
        for command in self.commands:
            kind, cycle = command[0], command[1]
            if kind == "W":
                lines.append(f"{cycle} W {command[2]:03x} {command[3]:08x} {command[4]:x} "
                             f"{command[5]}")
            elif kind == "R":
                lines.append(f"{cycle} R {command[2]:03x} {command[3]}")
            else:
                lines.append(f"{cycle} P {command[2]:03x} {command[3]:08x} {command[4]:08x} "
                             f"{command[5]}")
        put("apb.txt", lines)
        memory = []
        for key in MEMORY_KEYS:
            value = self.memory[key]
            if isinstance(value, tuple):
                value = f"{value[0]} {value[1]}"
            memory.append(f"{key} = {value}")
        put("memory.cfg", memory)
        put("errors.txt", ["# R|B first last low high"]
            + [f"{k} {f} {l} {lo:010x} {hi:010x}" for k, f, l, lo, hi in self.errors])
        put("preset.txt", ["# address data"]
            + [f"{a:010x} {d:032x}" for a, d in sorted(self.presets.items())])
        put("stray.txt", ["# cycle B|R id"] + [f"{c} {k} {i}" for c, k, i in self.strays])


def load_case(name):
    path = os.path.join(CASES, name + ".py")
    if not os.path.exists(path):
        raise SystemExit(f"no case {name} in {CASES}")
    spec = importlib.util.spec_from_file_location(f"hist_case_{name}", path)
    case = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(case)
    return case


def case_names():
    return sorted(name[:-3] for name in os.listdir(CASES)
                  if name.endswith(".py") and not name.startswith("_"))


def generate(name, build, seed, out):
    start = time.perf_counter()
    case = load_case(name)
    seed = case.SEED if seed is None else seed
    log(f"{name}: build {build.name}, seed {seed}")
    builds = getattr(case, "BUILDS", model.BUILDS)
    if build.name not in builds:
        raise CaseError(f"{name} runs at the builds {', '.join(builds)} only")
    test = Test(name, build, seed)
    case.build(test)
    if test.cycles is None:
        raise CaseError("the case did not call finish() or end()")

    # Check that every record has a decided bin under the planned configuration
    if test.layout is not None and test.records:
        try:
            result = test.geometry().bins([word for _, _, word in test.records])
        except model.ModelError as error:
            raise CaseError(f"{name}: {error}") from None
        causes = np.bincount(result["cause"], minlength=len(model.CAUSES) + 1)
        text = ", ".join(f"{model.CAUSES[i - 1].lower()} {causes[i]}"
                         for i in range(1, len(causes)) if causes[i])
        log(f"  planned bins: {causes[0]} binned" + (f", rejected {text}" if text else ""))
    log(f"  {len(test.records)} records, {len(test.commands)} APB lines, {len(test.frames)} "
        f"frame pulses, {test.cycles} cycles")
    for text in test.notes:
        log(f"  {text}")
    test.write_folder(out)
    log(f"  wrote {out} in {time.perf_counter() - start:.1f} s")
    return test


def main():
    parser = argparse.ArgumentParser(description="Write histogrammer test folders.")
    parser.add_argument("name", help="case name in dv/tests/cases/hist, or all")
    parser.add_argument("--build", default="default", help=", ".join(model.BUILDS))
    parser.add_argument("--seed", type=int, help="override the case's seed")
    parser.add_argument("--out", help="output folder (default build/hist_tests/NAME)")
    args = parser.parse_args()
    build = Build.named(args.build)
    names = case_names() if args.name == "all" else [args.name]
    failed = []
    for name in names:
        if len(names) == 1:
            out = args.out or os.path.join(REPO, "build", "hist_tests", name)
        else:
            out = os.path.join(args.out or os.path.join(REPO, "build", "hist_tests"), name)
        try:
            generate(name, build, args.seed, out)
        except CaseError as error:
            log(f"  FAIL {error}")
            failed.append(name)
    if failed:
        log(f"cases that could not be generated: {' '.join(failed)}")
        sys.exit(1)


if __name__ == "__main__":
    main()
