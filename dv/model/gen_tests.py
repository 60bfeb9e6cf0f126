#!/usr/bin/env python3
"""Thyone-PET test generator."""

import argparse
import hashlib
import importlib.util
import os
import sys
import time

# Cap BLAS threads because other jobs share the machine
os.environ.setdefault("OPENBLAS_NUM_THREADS", "2")
os.environ.setdefault("OMP_NUM_THREADS", "2")

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
REPO = os.path.normpath(os.path.join(HERE, "..", ".."))
CASES = os.path.join(REPO, "dv", "tests", "cases")
sys.path.insert(0, HERE)

import library
import light
import readout
import thy_model as model
from thy_model import AUTO, FIELD_20, INCR, REG, SIZE_8, SKIP, Command

LIBRARY_SEED = 1
CORRECTION_SEED = 2
SINK_VARIANTS = (11, 12, 13)


def log(text):
    print(text, flush=True)


def cached_tables(params, mask, cache):
    """Return (library, correction) for ``params`` and ``mask``, built once per cache folder."""
    mask = np.asarray(mask, dtype=bool)
    bits = sum(1 << int(channel) for channel in np.flatnonzero(mask))

    # Key the cache on the sources too, so that a changed light model rebuilds it
    digest = hashlib.sha1()
    for module in (light, library, model):
        with open(module.__file__, "rb") as handle:
            digest.update(handle.read())
    path = os.path.join(cache, f"library_{params.key}_m{bits:x}_{digest.hexdigest()[:10]}.npz")
    if os.path.exists(path):
        with np.load(path) as stored:
            return stored["library"], stored["correction"]

    # Build the library and the correction table for this mask
    start = time.perf_counter()
    log(f"  building library {params.key} mask {bits:x} (cached in {cache})")
    geometry = light_params(params)
    patterns = library.build_library(geometry, np.random.default_rng(LIBRARY_SEED), mask)
    correction = library.build_correction(geometry, model.cell_function(params),
                                          np.random.default_rng(CORRECTION_SEED), mask=mask,
                                          batched=True, library=patterns, win=params.win)
    os.makedirs(cache, exist_ok=True)

    # Write under a private name so that parallel runs never read half a file
    temporary = f"{path}.{os.getpid()}.npz"
    np.savez(temporary, library=patterns, correction=correction)
    os.replace(temporary, path)
    log(f"  library built in {time.perf_counter() - start:.1f} s")
    return patterns, correction


def light_params(params):
    return light.Params(ch_side=params.ch_side, grid=params.grid, doi_bins=params.doi_bins)


class Frame:
    """Raw channels of one event before framing."""

    def __init__(self, charges, stamps, hits, site=None, compton=None):
        self.charges = np.array(charges, dtype=np.int64)
        self.stamps = np.array(stamps, dtype=np.int64)
        self.hits = np.array(hits, dtype=bool)

        # Keep the light model's truth. A copy drops it, because copies get altered.
        self.site = site
        self.compton = compton

    def copy(self):
        return Frame(self.charges, self.stamps, self.hits)

    def beats(self):
        return readout.frame(self.charges, self.stamps, self.hits)


class Test:
    """Builder for one test folder."""

    def __init__(self, name, params, seed, cache):
        self.name = name
        self.params = params
        self.seed = seed
        self.cache = cache
        self.rng = np.random.default_rng(seed)
        self.geometry = light_params(params)
        self.module = light.make_module(self.geometry, self.rng)
        self.mask = np.zeros(params.n_ch, dtype=bool)
        self.offset_spread = 200
        self.kcode = 0
        self.e_low = 0
        self.e_high = FIELD_20
        self.commands = []
        self.apb_done = -1
        self.apb_last = -1
        self.resets = []
        self.end_cycle = None
        self.notes = []
        self.arrays = {}
        self.every_cycle = False
        self._tables = None

    # Tables
    @property
    def tables(self):
        if self._tables is None:
            self._tables = self.make_tables(self.mask)
        return self._tables

    def make_tables(self, mask):
        """Return tables from the light model for ``mask``."""
        patterns, correction = cached_tables(self.params, mask, self.cache)
        offsets = library.time_offsets(self.params, self.rng, self.offset_spread)
        return model.Tables(self.params, patterns, correction, offsets,
                            self.module.pedestal_table(), self.module.gain_table(), mask,
                            self.module.skew_table())

    def use_mask(self, mask):
        if self._tables is not None:
            raise RuntimeError("set the mask before the tables are built")
        self.mask = np.asarray(mask, dtype=bool)

    def configure(self, kcode=None, e_low=None, e_high=None):
        """Set the configuration that setup applies."""
        if kcode is not None:
            self.kcode = kcode
        if e_low is not None:
            self.e_low = e_low
        if e_high is not None:
            self.e_high = e_high

    # Events
    def light_frames(self, count, **options):
        """Return ``count`` light-model frames with their first site and Compton flag."""
        events = light.simulate(self.geometry, self.module, self.rng, count, **options)
        return [Frame(events.charges[i], events.stamps[i], events.hits[i], events.site1[i],
                      bool(events.compton[i])) for i in range(count)]

    def energy(self, frame, tables=None):
        calibrated, _ = model.calibrate(tables or self.tables, frame.charges)
        return int(calibrated.sum())

    def photopeak(self, count=400):
        """Return the median energy sum of central photopeak events."""
        side = self.geometry.side
        box = (0.3 * side, 0.7 * side, 0.3 * side, 0.7 * side)
        events = light.simulate(self.geometry, self.module, np.random.default_rng(self.seed + 1),
                                count, xy_box=box, p_compton=0.0)
        return int(np.median([self.energy(Frame(c, s, h)) for c, s, h in
                              zip(events.charges, events.stamps, events.hits)]))

    def result(self, frame, kcode=None, tables=None):
        """Return (record, search) for a frame without timing, or None when rejected."""
        return model.process(self.params, tables or self.tables, frame.charges, frame.stamps,
                             frame.hits, self.kcode if kcode is None else kcode)

    def tune_energy(self, frame, target, tables=None):
        """Return a copy of ``frame`` with one channel changed so that its energy sum is ``target``."""
        tables = tables or self.tables
        calibrated, _ = model.calibrate(tables, frame.charges)
        for channel in np.argsort(-calibrated):
            if tables.mask[channel]:
                continue
            rest = int(calibrated.sum() - calibrated[channel])
            trial = np.arange(model.CHARGE_MAX)
            value = (np.maximum(trial - tables.pedestal[channel], 0) * tables.gain[channel]
                     + (1 << 14)) >> 15
            found = np.flatnonzero(np.minimum(value, model.CHARGE_MAX) == target - rest)
            if found.size:
                tuned = frame.copy()
                tuned.charges[channel] = trial[found[0]]
                if self.energy(tuned, tables) != target:
                    raise AssertionError("energy tuning missed its target")
                return tuned
        raise RuntimeError(f"cannot tune the frame to energy {target}")

    def with_hits(self, frame, stamps):
        """Return a copy of ``frame`` hit exactly on the channels of ``stamps`` (channel: stamp)."""
        shaped = frame.copy()
        shaped.hits[:] = False
        for channel, stamp in stamps.items():
            shaped.hits[channel] = True
            shaped.stamps[channel] = stamp % model.STAMP_MOD
        return shaped

    def poisson_cycles(self, count, mean, start):
        gaps = np.maximum(1, np.rint(self.rng.exponential(mean, count))).astype(int)
        return list(start + np.cumsum(gaps) - gaps[0])

    # Stimulus
    def add(self, cycle, kind, *args):
        command = Command(int(cycle), kind, list(args))
        self.commands.append(command)
        return command

    def send(self, cycle, frame):
        """Offer every beat of a frame from ``cycle``, return the nominal next free cycle."""
        beats = frame.beats() if isinstance(frame, Frame) else frame
        for tdata, tuser, tlast in beats:
            self.add(cycle, "BEAT", tdata, tuser, int(tlast))
        return cycle + len(beats)

    def apb_write(self, cycle, register, data):
        """Queue an APB write and return its access cycle on an idle bus outside reset."""
        self.add(cycle, "APBW", REG[register], int(data))
        return self._apb_cycle(cycle)

    def apb_read(self, cycle, register, expected=AUTO):
        self.add(cycle, "APBR", REG[register], expected)
        return self._apb_cycle(cycle)

    def _apb_cycle(self, cycle):
        setup = max(cycle, self.apb_done + 1)

        # The testbench drops a transfer that meets rst_n low and sets it up again in the second
        # cycle after the reset, so a transfer queued inside a reset lands two cycles after it
        start = max(cycle, self.apb_last + 1)
        for begin, length in sorted(self.resets):
            if begin - 1 <= start < begin + length:
                start = begin + length + 1
                setup = max(setup, start)
        access = setup + 1
        self.commands[-1].predicted = access
        self.apb_done = access
        self.apb_last = access
        return access

    def apply(self, cycle, enable=1, kcode=None, e_low=None, e_high=None):
        """Write any changed shadows, then CTRL with APPLY, return the APPLY access cycle."""
        for register, value in (("CFG_K", kcode), ("CFG_E_LOW", e_low), ("CFG_E_HIGH", e_high)):
            if value is not None:
                cycle = self.apb_write(cycle, register, value)
        return self.apb_write(cycle, "CTRL", enable | 0x2)

    def poll(self, cycle, register, mask, value):
        """Queue an APB poll and return the access cycle of its matching read."""
        command = self.add(cycle, "POLL", REG[register], mask, value)
        run = self.predict()
        done = None
        for predicted in run.commands:
            if predicted.kind == "POLL" and predicted.cycle == cycle:
                done = predicted.done
        if done is None:
            raise model.StimulusError(f"POLL at {cycle} never matches")
        command.predicted = done
        self.apb_done = done
        self.apb_last = done
        return done

    def stable_read(self, run, cycle, register, limit=400):
        """Add a read of ``register`` at the first cycle from ``cycle`` where the state is steady."""
        for access in range(max(cycle, self.apb_done + 2), cycle + limit):
            if run.stable(access):
                return self.apb_read(access - 1, register)
        return None

    def sink(self, cycle, level):
        self.add(cycle, "SINK", level)

    def sink_random(self, cycle, percent, seed):
        self.add(cycle, "SINKRAND", percent, seed)

    def reset(self, cycle, length):
        self.add(cycle, "RESET", length)
        self.resets.append((cycle, length))
        self.apb_done = max(self.apb_done, cycle + length - 1)

    def axi_write(self, cycle, address, words, identifier=0, burst=INCR, size=SIZE_8,
                  length=None, response=AUTO, strobes=None, hold_beat=None, hold_response=None):
        """Queue a write burst, with a strobe per word when ``strobes`` is given.

        ``hold_beat`` (beat, cycle) offers that W beat from ``cycle`` and no earlier, and
        ``hold_response`` takes the B response in that cycle exactly.
        """
        length = len(words) - 1 if length is None else length
        args = [identifier, address, length, burst, size, response, [int(word) for word in words]]
        if strobes is not None:
            args.append([int(strobe) for strobe in strobes])
        self.hold(cycle, hold_beat, hold_response)
        return self.add(cycle, "AXIW", *args)

    def axi_read(self, cycle, address, length, identifier=0, burst=INCR, size=SIZE_8,
                 response=AUTO, data=AUTO, hold_response=None, hold_beat=None):
        """Queue a read burst, whose last R beat is taken in cycle ``hold_response`` if given.

        ``hold_beat`` (beat, cycle) takes that R beat in ``cycle`` exactly.
        """
        self.hold(cycle, None, hold_response)
        if hold_beat is not None:
            self.add(cycle, "AXIHOLDR", int(hold_beat[0]), int(hold_beat[1]))
        return self.add(cycle, "AXIR", identifier, address, length, burst, size, response, data)

    def axi_cut(self, cycle, phase, beats=None):
        """Expect the next burst to be cut by reset in ``phase``: address, taken, data or response."""
        args = [phase] if beats is None else [phase, int(beats)]
        self.add(cycle, "AXICUT", *args)

    def axi_retry(self, cycle, mode):
        """Offer bursts cut by reset again from the ``first`` or ``second`` cycle after it."""
        self.add(cycle, "AXIRETRY", mode)

    def hold(self, cycle, beat, response):
        if beat is not None:
            self.add(cycle, "AXIHOLDW", int(beat[0]), int(beat[1]))
        if response is not None:
            self.add(cycle, "AXIHOLDRESP", int(response))

    def axi_wlast(self, cycle, mode):
        """Drive wlast on write bursts from ``cycle`` as ``mode``: last, late, none or a beat."""
        self.add(cycle, "AXIWLAST", mode)

    def axi_stall(self, cycle, percent, seed):
        """Stall W, B and R at random on bursts from ``cycle``, or stop with ``percent`` 0."""
        self.add(cycle, "AXISTALL", percent, seed)

    def end(self, cycle):
        self.end_cycle = cycle

    def note(self, text):
        self.notes.append(text)

    def save_array(self, name, values):
        """Keep ``values`` for ``name``.npy in the test folder, for analysis after the run."""
        self.arrays[name] = np.asarray(values)

    # Model
    def block(self):
        return model.Block(self.params, self.tables, self.kcode, self.e_low, self.e_high)

    def predict(self, until=None):
        """Run the model on the stimulus so far and return the ``Run``."""
        last = max([c.cycle for c in self.commands] + [0])
        commands = [Command(c.cycle, c.kind, list(c.args)) for c in self.commands]
        commands.append(Command(until or last + 2000, "END"))
        run = self.block().run(commands, every_cycle=self.every_cycle)
        run.commands = commands
        return run

    def finish(self):
        if self.end_cycle is None:
            raise RuntimeError("the case did not call end()")
        self.commands.append(Command(self.end_cycle, "END"))
        self.commands.sort(key=lambda command: command.cycle)
        run = self.block().run(self.commands, every_cycle=self.every_cycle)

        # Check the APB access cycles the case relied on
        for command in self.commands:
            predicted = getattr(command, "predicted", None)
            if predicted is not None and predicted < (1 << 40) and command.done != predicted:
                raise model.StimulusError(f"{command.kind} at {command.cycle} was planned for "
                                          f"cycle {predicted}, the model gives {command.done}")

        # Check that a random sink cannot change contents or counters
        if any(command.kind == "SINKRAND" for command in self.commands):
            for seed in SINK_VARIANTS:
                other = self.block().run([Command(c.cycle, c.kind, list(c.args))
                                          for c in self.commands], sink_seed=seed,
                                         every_cycle=self.every_cycle)
                same = [e.record for e in other.records] == [e.record for e in run.records]
                if not same or other.counters != run.counters:
                    raise model.StimulusError(f"random sink seed {seed} changes the results")
        return run

    # Files
    def setup_lines(self):
        active = 1 | (min(self.kcode, model.KLOG_MAX) << 4)
        return [f"# {self.name} setup, seed {self.seed}, parameters {self.params.text()}",
                f"APBR {REG['ID']:03x} {model.PKG['ID_VALUE']:08x}",
                f"APBR {REG['PARAM']:03x} {self.params.register_value():08x}",
                f"APBW {REG['CTRL']:03x} 00000004",
                f"POLL {REG['STATUS']:03x} 00000001 00000001",
                "LOAD tables.txt",
                f"APBW {REG['CTRL']:03x} 00000000",
                f"APBW {REG['CFG_K']:03x} {self.kcode:08x}",
                f"APBW {REG['CFG_E_LOW']:03x} {self.e_low:08x}",
                f"APBW {REG['CFG_E_HIGH']:03x} {self.e_high:08x}",
                f"APBW {REG['CTRL']:03x} 00000003",
                f"APBR {REG['ACTIVE']:03x} {active:08x}",
                f"APBR {REG['STATUS']:03x} 00000006",
                "WAIT 16"]

    def stim_lines(self):
        lines = ["# cycle, count, level, id, len, burst, size and resp decimal, other fields hex"]
        for command in self.commands:
            c = command.cycle
            args = command.args
            if command.kind == "BEAT":
                lines.append(f"{c} BEAT {args[0]:032x} {args[1]:03x} {args[2]}")
            elif command.kind == "APBW":
                lines.append(f"{c} APBW {args[0]:03x} {args[1]:08x}")
            elif command.kind == "APBR":
                value = SKIP if args[1] == SKIP else f"{args[1]:08x}"
                lines.append(f"{c} APBR {args[0]:03x} {value}")
            elif command.kind == "POLL":
                lines.append(f"{c} POLL {args[0]:03x} {args[1]:08x} {args[2]:08x}")
            elif command.kind in ("SINK", "SINKRAND", "RESET", "AXISTALL", "AXIWLAST",
                                  "AXIHOLDW", "AXIHOLDRESP", "AXIHOLDR", "AXICUT", "AXIRETRY"):
                lines.append(" ".join([str(c), command.kind] + [str(arg) for arg in args]))
            elif command.kind in ("AXIW", "AXIR"):
                identifier, address, length, burst, size, response, data = args[:7]
                words = [SKIP] * (length + 1) if data == SKIP else [f"{word:016x}" for word in data]
                kind = command.kind
                if len(args) > 7:
                    kind = "AXIWS"
                    words = [f"{word} {strobe:02x}" for word, strobe in zip(words, args[7])]
                lines.append(f"{c} {kind} {identifier} {address:06x} {length} {burst} "
                             f"{size} {response} " + " ".join(words))
            elif command.kind == "END":
                lines.append(f"{c} END")
        return lines

    def write(self, out, run):
        os.makedirs(out, exist_ok=True)

        def put(name, lines):
            with open(os.path.join(out, name), "w") as handle:
                handle.write("\n".join(lines) + "\n")

        put("setup.txt", self.setup_lines())
        put("tables.txt", [f"{address:06x} {data:016x} {strobe:02x}"
                           for address, data, strobe in self.tables.load_lines()])
        put("stim.txt", self.stim_lines())
        put("expect.txt", ["# record hex, handshake cycle decimal, last beat cycle decimal"] + run.expect_lines())
        put("expect_counters.txt", ["# counter snapshot after END, decimal"]
            + [f"{name} {value}" for name, value in run.counters.items()])
        put("expect_neighbors.txt", ["# kcode, then index and distance of the 16 kept entries, decimal"]
            + run.neighbor_lines())
        for name, values in self.arrays.items():
            np.save(os.path.join(out, name + ".npy"), values)


def load_case(name):
    path = os.path.join(CASES, name + ".py")
    if not os.path.exists(path):
        raise SystemExit(f"no case {name} in {CASES}")
    spec = importlib.util.spec_from_file_location(f"case_{name}", path)
    case = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(case)
    return case


def case_names():
    return sorted(name[:-3] for name in os.listdir(CASES)
                  if name.endswith(".py") and not name.startswith("_"))


def group_names(name, params):
    """Return the cases of ``name``, where long cases are those that set LONG.

    A case that sets PARAMS joins a group only at that parameter set.
    """
    if name not in ("all", "short", "long"):
        return [name]
    cases = {case: load_case(case) for case in case_names()}
    names = [case for case, module in cases.items()
             if getattr(module, "PARAMS", params.key) == params.key]
    if name == "all":
        return names
    return [case for case in names if getattr(cases[case], "LONG", False) == (name == "long")]


def generate(name, params, seed, out, cache, every_cycle=False):
    start = time.perf_counter()
    case = load_case(name)
    seed = case.SEED if seed is None else seed
    log(f"{name}: seed {seed}, parameters {params.text()}")
    test = Test(name, params, seed, cache)
    test.every_cycle = every_cycle
    case.build(test)
    log(f"  {len(test.commands)} commands, running the model")
    run = test.finish()
    if hasattr(case, "check"):
        case.check(test, run)
    test.write(out, run)

    # Report what the test covers
    counters = " ".join(f"{key[4:].lower()}={value}" for key, value in run.counters.items() if value)
    recentered = sum(1 for event in run.records if event.search.recentered)
    log(f"  {len(run.records)} records ({recentered} re-centered), {run.cycles} cycles")
    log(f"  counters: {counters}")
    for text in test.notes:
        log(f"  {text}")
    log(f"  wrote {out} in {time.perf_counter() - start:.1f} s")
    return run


def main():
    parser = argparse.ArgumentParser(description="Write Thyone-PET test folders.")
    parser.add_argument("name", help="case name in dv/tests/cases, or all, short or long")
    parser.add_argument("--seed", type=int, help="override the case's seed")
    parser.add_argument("--out", help="output folder (default build/tests/NAME)")
    parser.add_argument("--params", default="8,32,7,4", help="CH_SIDE,GRID,WIN,DOI_BINS")
    parser.add_argument("--cache", default=os.path.join(REPO, "build", "cache"),
                        help="library cache folder")
    parser.add_argument("--every-cycle", action="store_true",
                        help="step the model through every cycle (slow, for cross-checks)")
    args = parser.parse_args()
    params = model.Params.parse(args.params)
    names = group_names(args.name, params)
    for name in names:
        if len(names) == 1:
            out = args.out or os.path.join(REPO, "build", "tests", name)
        else:
            out = os.path.join(args.out or os.path.join(REPO, "build", "tests"), name)
        generate(name, params, args.seed, out, args.cache, args.every_cycle)


if __name__ == "__main__":
    main()
