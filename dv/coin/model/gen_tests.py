#!/usr/bin/env python3
"""Coincidence processor test generator."""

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
CASES = os.path.join(REPO, "dv", "tests", "cases", "coin")
sys.path.insert(0, HERE)

import thy_coin_model as model
from thy_coin_model import MASK32, NEVER, REG, Build, Command

POWER_ON = 8
WATCHDOG = 20000
PHOTOPEAK = 8176


def log(text):
    print(text, flush=True)


class CaseError(Exception):
    pass


class Test:
    """Builder for one test folder."""

    def __init__(self, name, build, seed):
        self.name = name
        self.build = build
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.streams = []
        self.commands = []
        self.resets = [(0, POWER_ON)]
        self.syncs = []
        self.sink_lines = []
        self.cycles = None
        self.watchdog = WATCHDOG
        self.notes = []
        self.regs = dict(model.RESETS)
        self.plan = [(POWER_ON, 0, model.RESETS["TICK"])]
        self.apb_free = 0

    # Time base
    def anchor(self, cycle):
        """Return the time base (start, now, tick) in force at ``cycle``, the latest planned
        one where two start together."""
        found = None
        for item in self.plan:
            if item[0] <= cycle and (found is None or item[0] >= found[0]):
                found = item
        if found is None:
            raise CaseError(f"no time base at cycle {cycle}")
        return found

    def now(self, cycle):
        """Return the planned unwrapped now(cycle)."""
        start, value, tick = self.anchor(cycle)
        return value + tick * (cycle - start)

    def cycle_at(self, time, after=0):
        """Return the first cycle from ``after`` on with now >= ``time``."""
        start, value, tick = self.anchor(max(after, POWER_ON))
        cycle = start + max(0, -(-(time - value) // tick))
        return max(cycle, after)

    def floor(self, cycle):
        """Return the planned now - LATE_LIMIT - P_WAIT*TICK, the floor of an idle stream."""
        return self.now(cycle) - self.regs["LATE_LIMIT"] - self.build.p_wait * self.regs["TICK"]

    # Stimulus
    def single(self, cycle, stream, time=None, lag=None, valid=1, energy=PHOTOPEAK, pos_x=0,
               pos_y=0, doi=0, extra=0):
        """Offer a single from ``cycle`` and return its time, given or ``now(cycle) - lag``."""
        if time is None:
            time = self.now(cycle) - (0 if lag is None else lag)
        word = model.single_word(time, valid, energy, pos_x, pos_y, doi, extra)
        self.streams.append((int(cycle), int(stream), word))
        return time

    def random_payload(self):
        rng = self.rng
        return {"pos_x": int(rng.integers(0, 13108)), "pos_y": int(rng.integers(0, 13108)),
                "doi": int(rng.integers(0, 4)),
                "energy": int(np.clip(rng.normal(PHOTOPEAK, 380), 0, model.ENERGY_MAX)),
                "extra": int(rng.integers(0, 1 << 62)) << 64 | int(rng.integers(0, 1 << 62))}

    def sink(self, cycle, ready):
        self.sink_lines.append((int(cycle), int(ready)))

    def sync(self, cycle, value=None, ignored=False):
        """Pulse sync at ``cycle``, planning now(cycle + 1) from SYNC_HI:SYNC_LO unless the
        block is to ignore it."""
        self.syncs.append(int(cycle))
        if ignored:
            return
        if value is None:
            value = (self.regs["SYNC_HI"] << 32) | self.regs["SYNC_LO"]
        self.plan.append((cycle + 1, value & model.MASK40, self.regs["TICK"]))

    def reset(self, cycle, length):
        self.resets.append((int(cycle), int(length)))
        self.regs = dict(model.RESETS)
        self.plan.append((cycle + length, 0, self.regs["TICK"]))
        self.apb_free = max(self.apb_free, cycle + length + 1)

    def end(self, cycles):
        self.cycles = int(cycles)

    def note(self, text):
        self.notes.append(text)

    # APB
    def _access(self, cycle):
        setup = max(cycle, self.apb_free)
        access = setup + 1
        for start, length in self.resets:
            if start <= access <= start + length:
                access = start + length + 1
        self.apb_free = access + 1
        return access

    def write(self, cycle, register, data, strb=0xF):
        """Queue a write and return its planned access cycle."""
        address = REG[register] if isinstance(register, str) else register
        self.commands.append(Command(int(cycle), "W", address, int(data) & MASK32, strb))
        return self._access(cycle)

    def read(self, cycle, register):
        address = REG[register] if isinstance(register, str) else register
        self.commands.append(Command(int(cycle), "R", address))
        return self._access(cycle)

    def poll(self, cycle, register, mask, value, limit):
        """Queue a poll. Later accesses should name cycles past its end."""
        address = REG[register] if isinstance(register, str) else register
        self.commands.append(Command(int(cycle), "P", address, mask=mask, value=value,
                                     limit=int(limit)))
        access = self._access(cycle)
        self.apb_free = access + 1
        return access

    def configure(self, cycle, **values):
        """Write configuration registers in the order given, return the last access cycle."""
        access = cycle
        for name, value in values.items():
            access = self.write(cycle, name, value)
            self.regs[name] = value & ((1 << model.WIDTHS[name]) - 1)
            if name == "TICK":
                self.plan.append((access + 1, self.now(access + 1), self.regs["TICK"]))
        return access

    def accept_row(self, cycle, row, mask):
        """Write the acceptance row ``row`` from a bit mask of columns."""
        self.write(cycle, model.PKG["REG_ACCEPT_BASE"] + 8 * row, mask & MASK32)
        return self.write(cycle, model.PKG["REG_ACCEPT_BASE"] + 8 * row + 4, (mask >> 32) & MASK32)

    def random_accept(self, cycle, refuse=0.15):
        """Write every acceptance row, each pair refused with probability ``refuse``."""
        n = self.build.n_streams
        everything = (1 << n) - 1
        for row in range(n):
            refused = sum(1 << column for column in range(n) if self.rng.uniform() < refuse)
            cycle = self.accept_row(cycle, row, everything & ~refused)
        return cycle

    def random_stalls(self, start, end):
        """Stall the sink for 5 to 299 cycles at random gaps from ``start`` to ``end``."""
        cycle = start + int(self.rng.integers(100, 600))
        while cycle < end:
            length = int(self.rng.integers(5, 300))
            self.sink(cycle, 0)
            self.sink(cycle + length, 1)
            cycle += length + int(self.rng.integers(100, 1500))

    def enable(self, cycle, snapshot=False):
        return self.write(cycle, "CTRL", 1 | (2 if snapshot else 0))

    def disable(self, cycle, snapshot=False):
        return self.write(cycle, "CTRL", 2 if snapshot else 0)

    def read_counters(self, cycle, streams=True):
        """Read every counter and snapshot register, and the per-stream counters."""
        access = cycle
        for name in model.COUNTERS:
            access = self.read(cycle, "CNT_" + name)
        for name in model.SNAPS:
            access = self.read(cycle, "SNAP_" + name)
        if streams:
            for stream in range(self.build.n_streams):
                access = self.read(cycle, model.PKG["REG_CNT_STORED_BASE"] + 4 * stream)
                access = self.read(cycle, model.PKG["REG_CNT_DROPPED_BASE"] + 4 * stream)
        return access

    def drain(self, cycle, limit=None):
        """Disable, wait for IDLE, then take a snapshot and read it back."""
        if limit is None:
            limit = self.drain_cycles() + 2000
        self.disable(cycle)
        self.poll(cycle, "STATUS", 1, 1, limit)
        self.snapshot_at(0, enable=0)
        self.read(0, "STATUS")

    def snapshot_at(self, cycle, enable=1):
        """Take a snapshot and read it back, from ``cycle`` or after the previous access."""
        self.write(cycle, "CTRL", (enable & 1) | 2)
        return self.read_counters(cycle)

    def start(self, cycle=10, **config):
        """Check ID and PARAM, write the configuration, enable, return a cycle for traffic."""
        self.read(cycle, "ID")
        self.read(cycle, "PARAM")
        if config:
            self.configure(cycle, **config)
        return self.enable(cycle) + 2

    def finish(self, cycle, limit=None, margin=400):
        """Drain from ``cycle``, read the final snapshot and end the run after it."""
        self.drain(cycle, limit)
        self.end(self.last_access() + margin)

    def last_access(self):
        saved = self.cycles
        self.cycles = None
        run = self.predict()
        self.cycles = saved
        accesses = run.trace.apb.log
        return max(access.cycle for access in accesses) if accesses else 0

    def quiesce(self, cycle, margin=300, limit=None, enable=0):
        """Optionally disable, poll IDLE, and return a cycle safely past the poll's end."""
        if limit is None:
            limit = self.drain_cycles() + 4000
        if not enable:
            self.disable(cycle)
        self.poll(cycle, "STATUS", 1, 1, limit)
        return self.poll_end() + margin

    def reconfigure(self, cycle, margin=300, **config):
        """Disable, wait for IDLE, write ``config`` at a fixed cycle and enable, then return a
        cycle for new traffic."""
        after = self.quiesce(cycle, margin)
        if config:
            after = self.configure(after, **config)
        return self.enable(after) + 2

    def resync(self, cycle, value, margin=300, **config):
        """Disable, wait for IDLE, load SYNC with ``value`` and pulse sync, then enable."""
        after = self.quiesce(cycle, margin)
        after = self.configure(after, SYNC_LO=value & MASK32, SYNC_HI=value >> 32, **config)
        self.sync(after + 2, value)
        return self.enable(after + 3) + 2

    def poll_end(self):
        """Return the predicted cycle of the last poll's matching read."""
        saved = self.cycles
        self.cycles = None
        run = self.predict()
        self.cycles = saved
        ends = [access.cycle for access in run.trace.apb.log
                if access.poll is not None and access.poll[2]]
        if not ends:
            raise CaseError("no poll ends in the prediction")
        return max(ends)

    def drain_cycles(self):
        regs = self.regs
        span = regs["LATE_LIMIT"] + regs["DELAY"] + regs["WINDOW"]
        return span // max(1, regs["TICK"]) + self.build.lat_fixed + self.build.p_wait

    # Model
    def trace(self):
        resets = model.Resets([(start, start + length - 1) for start, length in self.resets])
        takes = model.take_cycles(self.ordered_streams(), resets, self.build.n_streams)
        commands = [Command(c.cycle, c.kind, c.addr, c.data, c.strb, c.mask, c.value, c.limit,
                            number + 1) for number, c in enumerate(self.commands)]
        end = self.cycles if self.cycles is not None else NEVER - 1
        return model.Trace(resets, takes, sorted(self.syncs), model.Levels(self.sink_lines),
                           model.ApbDriver(commands, resets), [], end)

    def predict(self):
        """Run the model on the stimulus so far, with polls answered by its own estimate."""
        return model.Model(self.build, predict=True).run(self.trace())

    def ordered_streams(self):
        last = {}
        for cycle, stream, _ in self.streams:
            if cycle < last.get(stream, -1):
                raise CaseError(f"stream {stream} offers at {cycle} after a later offer")
            last[stream] = cycle
        return sorted(self.streams, key=lambda item: item[0])

    # Files
    def write_folder(self, out):
        os.makedirs(out, exist_ok=True)
        for name in os.listdir(out):
            if name.startswith("mon_") or name.endswith(".txt") or name == "test.cfg":
                os.remove(os.path.join(out, name))

        def put(name, lines):
            with open(os.path.join(out, name), "w") as handle:
                handle.write("\n".join(lines) + "\n")

        put("test.cfg", [f"name = {self.name}", f"build = {self.build.name}",
                         f"seed = {self.seed}", f"cycles = {self.cycles}",
                         f"watchdog = {self.watchdog}"])
        put("reset.txt", ["# start length"] + [f"{s} {n}" for s, n in sorted(self.resets)])
        put("streams.txt", ["# cycle stream tdata"]
            + [f"{c} {s} {w:032x}" for c, s, w in self.ordered_streams()])
        put("sink.txt", ["# cycle ready"] + [f"{c} {r}" for c, r in sorted(self.sink_lines)])
        put("sync.txt", ["# cycle"] + [str(c) for c in sorted(self.syncs)])
        lines = ["# cycle W addr data strb, cycle R addr, cycle P addr mask value maxcycles"]
        for c in self.commands:
            if c.kind == "W":
                lines.append(f"{c.cycle} W {c.addr:03x} {c.data:08x} {c.strb:x}")
            elif c.kind == "R":
                lines.append(f"{c.cycle} R {c.addr:03x}")
            else:
                lines.append(f"{c.cycle} P {c.addr:03x} {c.mask:08x} {c.value:08x} {c.limit}")
        put("apb.txt", lines)
        for name, extra in getattr(self, "extra_files", {}).items():
            put(name, extra)


def load_case(name):
    path = os.path.join(CASES, name + ".py")
    if not os.path.exists(path):
        raise SystemExit(f"no case {name} in {CASES}")
    spec = importlib.util.spec_from_file_location(f"coin_case_{name}", path)
    case = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(case)
    return case


def case_names():
    return sorted(name[:-3] for name in os.listdir(CASES)
                  if name.endswith(".py") and not name.startswith("_"))


def summarize(run):
    verdicts = " ".join(f"{name}={count}" for name, count in sorted(run.verdicts().items(),
                                                                        key=str))
    groups = " ".join(f"{name.replace(' ', '_')}={count}"
                      for name, count in sorted(run.group_counts().items()))
    prompt = len(run.records[model.PROMPT])
    delayed = len(run.records[model.DELAYED])
    return [f"  singles: {verdicts}", f"  groups: {groups}",
            f"  records: {prompt} prompt, {delayed} delayed"]


def generate(name, build, seed, out):
    start = time.perf_counter()
    case = load_case(name)
    seed = case.SEED if seed is None else seed
    log(f"{name}: build {build.name}, seed {seed}")
    test = Test(name, build, seed)
    case.build(test)
    if test.cycles is None:
        raise CaseError("the case did not call end()")
    log(f"  {len(test.streams)} singles, {len(test.commands)} APB lines, {test.cycles} cycles")

    # Predict the run and refuse a case whose outcome the model cannot decide
    run = test.predict()
    for text in summarize(run):
        log(text)
    problems = [f"undecided: {text}" for text in run.undecided]
    problems += [f"model: {text}" for text in run.failures]
    if hasattr(case, "check"):
        try:
            case.check(test, run)
        except AssertionError as error:
            problems.append(f"case check: {error}")
    for text in test.notes:
        log(f"  {text}")
    if problems:
        for text in problems[:20]:
            log(f"  {text}")
        raise CaseError(f"{name} at build {build.name}: {len(problems)} problems")
    test.write_folder(out)
    log(f"  wrote {out} in {time.perf_counter() - start:.1f} s")
    return run


def main():
    parser = argparse.ArgumentParser(description="Write coincidence processor test folders.")
    parser.add_argument("name", help="case name in dv/tests/cases/coin, or all")
    parser.add_argument("--build", default="default", help=", ".join(model.BUILDS))
    parser.add_argument("--seed", type=int, help="override the case's seed")
    parser.add_argument("--out", help="output folder (default build/coin_tests/NAME)")
    args = parser.parse_args()
    build = Build.named(args.build)
    names = case_names() if args.name == "all" else [args.name]
    failed = []
    for name in names:
        if len(names) == 1:
            out = args.out or os.path.join(REPO, "build", "coin_tests", name)
        else:
            out = os.path.join(args.out or os.path.join(REPO, "build", "coin_tests"), name)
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
