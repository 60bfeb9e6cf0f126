#!/usr/bin/env python3
"""Coincidence processor reference model self-test."""

import io
import os
import shutil
import sys
import time
from contextlib import redirect_stdout

# Cap BLAS threads because other jobs share the machine
os.environ.setdefault("OPENBLAS_NUM_THREADS", "2")
os.environ.setdefault("OMP_NUM_THREADS", "2")

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import check as checker
import gen_tests
import source
import thy_coin_model as model
from thy_coin_model import NEVER, PKG, REG, Build

REPO = os.path.normpath(os.path.join(HERE, "..", "..", ".."))
SCRATCH = os.path.join(REPO, "build", "coin_model", "self_test")
failures = []
passes = []


def check(name, condition, detail=""):
    status = "ok  " if condition else "FAIL"
    print(f"  {status} {name} {detail}", flush=True)
    if not condition:
        failures.append(name)
    else:
        passes.append(name)


def section(title):
    print(title, flush=True)
    return time.perf_counter()


def done(start):
    print(f"  took {time.perf_counter() - start:.2f} s", flush=True)


def new_test(build="small", name="hand"):
    return gen_tests.Test(name, Build.named(build), 1)


def run_of(test, cycles=None):
    test.end(cycles if cycles is not None else max([c for c, _, _ in test.streams] + [0]) + 4000)
    return test.predict()


def verdicts_in_order(run):
    return [s.verdict for s in run.singles]


# Builds and fields
def test_builds():
    start = section("builds and package")
    expected = {"default": (104, 6, 132), "small": (12, 1, 30), "odd": (34, 4, 58),
                "large": (136, 6, 164)}
    for name, (p_wait, depth, latency) in expected.items():
        build = Build.named(name)
        figures = (build.p_wait, build.tree_depth, build.lat_fixed)
        check(f"{name} P_WAIT, TREE_DEPTH, LAT_FIXED", figures == (p_wait, depth, latency))
    check("PARAM at default", Build.named("default").param_value() == 0x40082030,
          f"{Build.named('default').param_value():08x}")
    check("ID reads THC1", PKG["ID_VALUE"] == 0x54484331)
    check("largest DELAY at default, WINDOW 256",
          Build.named("default").largest_delay(256) == 15934)
    check("largest DELAY at small, WINDOW 100", Build.named("small").largest_delay(100) == 1414)
    junk = (1 << 127) | (1 << 53)
    word = model.single_word(0xABCDE, 1, 0x12345, 0x1111, 0x2222, 0x2A, extra=junk)
    fields = model.Payload.of(word)
    check("single fields round trip",
          (fields.pos_x, fields.pos_y, fields.doi, fields.energy) == (0x1111, 0x2222, 0x2A, 0x12345)
          and (word >> 32) & 0xFFFFF == 0xABCDE and (word >> 52) & 1 == 1)
    check("ignored bits stay out of the fields", word & model.IGNORED_BITS == junk)
    done(start)


def test_extension():
    start = section("time extension and the late and early limits")
    test = new_test()
    cycle = test.start()
    late_limit, lead = test.regs["LATE_LIMIT"], test.regs["LEAD"]

    # now(c) = 128 * (c - 8) after the power-on reset
    check("now after reset", test.now(8) == 0 and test.now(100) == 128 * 92)
    for offset, lag in enumerate([late_limit + 1, late_limit, -lead, -lead - 1]):
        test.single(cycle + 3 * offset, 0, time=test.now(cycle + 3 * offset) - lag)
    run = run_of(test)
    check("late by one, at the limit, at the lead, early by one",
          verdicts_in_order(run) == ["late", "stored", "stored", "early"],
          str(verdicts_in_order(run)))
    stored = [s for s in run.singles if s.verdict == "stored"]
    check("extended time is now minus the lag", stored[0].u == test.now(cycle + 3) - late_limit)

    # A lag of 5 across the stamp wrap, now = 5 * 2**20 + 3 and TIME = 2**20 - 2
    test = new_test()
    test.resync(test.start(), 5 * (1 << 20) + 3 - 128 * 10)
    cycle = test.syncs[-1] + 11
    test.single(cycle, 0, time=(1 << 20) - 2)
    run = run_of(test)
    single = run.singles[-1]
    check("lag across the 2**20 wrap", test.now(cycle) == 5 * (1 << 20) + 3
          and single.u == 5 * (1 << 20) - 2 and single.verdict == "stored",
          f"now {test.now(cycle)} u {single.u}")
    done(start)


def test_arbiter():
    start = section("port buffers and the round-robin arbiter")
    test = new_test()
    cycle = test.start()
    for beat in range(3):
        for stream in range(2):
            test.single(cycle + beat, stream, lag=1000 - beat * 128 + stream)
    run = run_of(test)
    verdicts = [(s.stream, s.cycle - cycle, s.verdict, s.grant and s.grant - cycle)
                for s in run.singles]
    # Both enter at c, grant 0 and both enter at c+1, grant 1 at c+2 and stream 1 drops
    expected = [(0, 0, "stored", 1), (1, 0, "stored", 2), (0, 1, "stored", 3),
                (1, 1, "stored", 4), (0, 2, "stored", 5), (1, 2, "buffer", None)]
    check("grants and the buffer drop worked by hand", verdicts == expected, str(verdicts))

    # A disabled block drops at the port
    test = new_test()
    test.single(20, 1, lag=1000)
    run = run_of(test)
    check("disabled drop", verdicts_in_order(run) == ["disabled"])
    done(start)


def pair_records(run, kind=0):
    return [(r.pair[0].stream, r.pair[1].stream) for r in run.records[kind]]


def test_groups():
    start = section("merge order, windows and delayed groups")
    test = new_test("default")
    cycle = test.start(POLICY=1)
    window, delay = test.regs["WINDOW"], test.regs["DELAY"]
    base = test.now(cycle) - 100000

    # Equal times with stream 5 taken first and stream 2 merged first, and t0 + WINDOW
    test.single(cycle, 5, time=base, energy=5000)
    test.single(cycle + 4, 2, time=base, energy=5001)
    test.single(cycle + 6, 9, time=base + window, energy=5002)

    # t0 + WINDOW + 1 opens the next group
    test.single(cycle + 8, 9, time=base + window + 1, energy=5003)

    # Ends of the first opener's delayed window, inside and one LSB outside
    for offset, stream in ((delay - 1, 11), (delay, 12), (delay + window, 13),
                           (delay + window + 1, 14)):
        test.single(cycle + 30, stream, time=base + offset, energy=5100 + stream)
    run = run_of(test)
    groups = [[m.stream for m in g.members] for g in run.sessions[-1].closed[0]]
    check("prompt groups", groups[:2] == [[2, 5, 9], [9]], str(groups))
    check("prompt records in pair order", pair_records(run)[:3] == [(2, 5), (2, 9), (5, 9)],
          str(pair_records(run)))
    delayed = [(g.opener.stream, [m.stream for m in g.members])
               for g in run.sessions[-1].closed[1]]
    check("delayed group takes D and D + W only", delayed[0] == (2, [12, 13]), str(delayed))
    check("delayed records pair the opener", pair_records(run, 1)[:2] == [(2, 12), (2, 13)])
    done(start)


def test_policies():
    start = section("policies")
    session = model.Session.__new__(model.Session)

    class Member:
        def __init__(self, energy):
            self.payload = model.Payload(0, 0, 0, energy)

    kept = [Member(e) for e in (7000, 9000, 9000, 8000)]
    for policy, prompt, delayed in (
            (model.KILL, [], []),
            (model.ALL_PAIRS, [(0, 1), (0, 2), (0, 3), (1, 2), (1, 3), (2, 3)],
             [(0, 1), (0, 2), (0, 3)]),
            (model.HIGHEST, [(1, 2)], [(0, 1)])):
        session.policy = policy
        check(f"policy {policy} prompt pairs", session.prompt_pairs(kept) == prompt)
        check(f"policy {policy} delayed pairs", session.delayed_pairs(kept) == delayed)
    session.policy = model.HIGHEST
    check("HIGHEST: the rest's highest may come first",
          session.prompt_pairs([Member(e) for e in (8000, 6000, 9000)]) == [(0, 2)])
    check("groups of two give one lookup under KILL",
          (setattr(session, "policy", model.KILL) or session.prompt_pairs(kept[:2])) == [(0, 1)])
    done(start)


def test_record_fields():
    start = section("record fields")

    class Single:
        def __init__(self, u, stream, energy):
            self.u = u
            self.stream = stream
            self.payload = model.Payload(0x100 + stream, 0x200 + stream, 3, energy)

    x = Single((5 << 32) + 1000, 7, 9000)
    y = Single((5 << 32) + 900, 3, 8000)
    fields = model.record_fields(model.record_word(model.PROMPT, 2, x, y, 2048))
    check("prompt: TIME from x, A is the lower module",
          (fields["time"], fields["module_a"], fields["module_b"]) == (1000, 3, 7))
    check("prompt: DT is B minus A", fields["dt"] == 100, str(fields["dt"]))
    check("prompt: sides", fields["a"].energy == 8000 and fields["b"].pos_x == 0x107)
    y = Single(x.u + 2048 + 30, 3, 8000)
    fields = model.record_fields(model.record_word(model.DELAYED, 300, x, y, 2048))
    check("delayed: member time reduced by DELAY", fields["dt"] == -30 and fields["kind"] == 1)
    check("SIZE saturates at 255", fields["size"] == 255)
    same = Single(x.u + 10, 7, 1)
    fields = model.record_fields(model.record_word(model.PROMPT, 2, x, same, 0))
    check("same module: A is x", fields["dt"] == 10 and fields["a"].energy == 9000)
    check("reserved bits are zero", fields["reserved"] == 0)
    done(start)


def test_rules_and_registers():
    start = section("configuration rules and registers")
    test = new_test("small")
    after = test.read(10, "STATUS")
    for name in ["ID", "PARAM", "CTRL"] + model.CONFIG:
        after = test.read(10, name)
    after = test.configure(after, DELAY=256)
    after = test.write(after, "CTRL", 3)
    after = test.read(after, "STATUS")
    after = test.configure(after, DELAY=1500, LATE_LIMIT=(1 << 19) - 4096, TICK=0, POLICY=3)
    after = test.write(after, "CTRL", 3)
    after = test.read(after, "STATUS")
    after = test.configure(after, DELAY=1414 + 128 + 1, LATE_LIMIT=100, TICK=1, POLICY=2,
                           WINDOW=100)
    after = test.write(after, "CTRL", 1)
    after = test.read(after, "STATUS")
    after = test.configure(after, DELAY=1414)
    after = test.write(after, "CTRL", 1)
    after = test.read(after, "STATUS")
    after = test.write(after, 0x038, 5)
    after = test.read(after, 0x038)
    after = test.read(after, PKG["REG_ACCEPT_BASE"] + 4)
    after = test.read(after, PKG["REG_ACCEPT_BASE"] + 16)
    after = test.write(after, "WINDOW", 7)
    test.end(after + 10)
    run = test.predict()
    reads = [a for a in run.accesses if not a.write]
    values = [a.expect for a in reads]
    check("STATUS after reset is IDLE", values[0] == 1)
    check("reset values", values[1:4] == [0x54484331, Build.named("small").param_value(), 0]
          and values[4:14] == [256, 2048, 0, 262144, 4096, 128, 0, 0xFFFFF, 0, 0],
          str(values[4:14]))
    writes = [a for a in run.accesses if a.write and a.addr == REG["CTRL"]]
    bits = {name: 1 << model.STATUS_BITS[name] for name in model.RULES}
    check("DELAY = WINDOW refused", writes[0].expect_err == 1 and values[14] == 1 | bits["DELAY"])
    check("four rules refused at once",
          values[15] == 1 | bits["DELAY"] | bits["LIMITS"] | bits["TICK"] | bits["POLICY"],
          f"{values[15]:x}")
    check("opener rule refused alone, earlier bits kept",
          values[16] == values[15] | bits["OPENER"], f"{values[16]:x}")
    check("legal enable clears the bits", writes[3].expect_err == 0 and values[17] == 3,
          f"{values[17]:x}")
    unmapped = [a for a in run.accesses if a.addr == 0x038]
    check("unmapped address", [a.expect_err for a in unmapped] == [1, 1] and values[18] == 0)
    check("ACCEPT high word at two streams reads 0", values[19] == 0)
    check("ACCEPT row at N_STREAMS is unmapped", reads[20].expect_err == 1)
    window = [a for a in run.accesses if a.write and a.addr == REG["WINDOW"]]
    check("configuration write while enabled refused", window[-1].expect_err == 1)
    done(start)


def test_read_cycle():
    start = section("cycle at which a read samples its register")
    test = new_test("small")
    after = test.enable(10)
    first = test.read(after + 5, "STATUS")
    test.sync(first - 1, ignored=True)
    second = test.read(first, "STATUS")
    after = test.write(second, "STATUS", 0x4)
    third = test.read(after + 5, "STATUS")
    test.sync(third - 2, ignored=True)
    after = test.write(third, "CTRL", 0)
    test.read(after, "CTRL")
    test.end(after + 10)
    run = test.predict()
    reads = [a for a in run.accesses if not a.write]
    values = [a.expect for a in reads]
    ignored = 1 << PKG["STATUS_SYNC_IGNORED"]
    check("a read samples in the cycle before its access cycle",
          all(a.sampled == a.cycle - 1 for a in reads) and
          all(a.sampled == a.cycle for a in run.accesses if a.write))
    check("ignored sync in the setup cycle not seen", not values[0] & ignored, f"{values[0]:x}")
    check("ignored sync seen by the next read", values[1] & ignored, f"{values[1]:x}")
    check("ignored sync in the cycle before the setup cycle seen", values[2] & ignored,
          f"{values[2]:x}")
    check("read in the access after a write returns the written value", values[3] == 0,
          f"{values[3]:x}")
    done(start)


def test_latency():
    start = section("latency bound of an isolated pair")
    test = new_test("default")
    cycle = test.start()
    base = test.now(cycle) - 100000
    test.single(cycle, 0, time=base)
    test.single(cycle + 2, 1, time=base + 40)
    run = run_of(test)
    record = run.records[0][0]
    group = record.group
    close = base + 256
    c0 = 8 + (close + 262144) // 128 + 1
    check("C0 is the first cycle with now - LATE_LIMIT past the close", group.c0 == c0,
          f"{group.c0} vs {c0}")
    check("bound is C0 + LAT_FIXED + S with S = 2", record.deadline == c0 + 132 + 2,
          f"{record.deadline - c0}")
    check("bound applies with the sink ready", record.applicable)
    done(start)


def test_general_bound():
    start = section("general latency bound and merge pace")

    # Ten records one cycle apart from C0 + 5, two cycles of work each
    records = [(cycle, cycle, 2) for cycle in range(105, 115)]
    check("no work leaves by C0 + LAT_FIXED", model.Work([]).latest(100, 10) == 110)
    check("each record seen adds two cycles", model.Work(records).latest(100, 10) == 130,
          str(model.Work(records).latest(100, 10)))
    work = model.Work(records + [(90, 120, 1), (80, 95, 5)])
    check("work that may fall after C0 counts, work done before it does not",
          work.latest(100, 10) == 131, str(work.latest(100, 10)))
    check("work between two cycles", work.between(100, 107) == 7, str(work.between(100, 107)))

    # A multiple of eight under ALL_PAIRS holds the merged stream for 28 cycles
    paced = {}
    for policy, stall in ((model.KILL, 0), (model.ALL_PAIRS, 0), (model.KILL, 30)):
        test = new_test("default")
        cycle = test.start(POLICY=policy)
        base = test.now(cycle) - 100000
        for stream in range(8):
            test.single(cycle, stream, time=base)
        later = base + (test.build.lat_fixed + 10) * test.regs["TICK"]
        test.single(cycle + 200, 10, time=later)
        test.single(cycle + 201, 11, time=later + 1)

        # Stall the sink once the floor passes the multiple's window
        if stall:
            first = cycle + (base + test.regs["WINDOW"] - test.floor(cycle)) // test.regs["TICK"]
            test.sink(first, 0)
            test.sink(first + stall, 1)
        run = run_of(test)
        groups = run.sessions[-1].closed[model.PROMPT]
        paced[policy, stall] = [group.paced for group in groups]
    check("the merge keeps pace without pair holds", paced[model.KILL, 0] == [True, True],
          str(paced[model.KILL, 0]))
    check("pair holds leave the next group behind", paced[model.ALL_PAIRS, 0] == [True, False],
          str(paced[model.ALL_PAIRS, 0]))
    check("a sink stall leaves the next group behind", paced[model.KILL, 30] == [True, False],
          str(paced[model.KILL, 30]))
    done(start)


def test_region():
    start = section("region full")
    test = new_test("small")
    cycle = test.start()
    base = test.now(cycle) - 20000
    for number in range(11):
        test.single(cycle + 2 * number, 1, time=base + 300 * number)
    run = run_of(test)
    check("depth 8 stored, then dropped", verdicts_in_order(run) == ["stored"] * 8 + ["region"] * 3,
          str(verdicts_in_order(run)))
    check("nothing undecided", not run.undecided, str(run.undecided[:2]))

    # A later single on the partner stream may release the region, which is undecided
    test.single(cycle + 40, 0, time=base + 5000)
    test.single(cycle + 41, 1, time=base + 5100)
    run = run_of(test)
    check("a release the model cannot time is reported", len(run.undecided) == 1,
          str(run.undecided))
    done(start)


def test_source():
    start = section("source model")
    ring = source.Ring()
    rng = np.random.default_rng(3)
    duration = 200e6
    singles = source.simulate(ring, rng, duration)
    rate = len(singles) / (duration * 1e-12) / ring.modules
    check("1.2 million singles per second per module", abs(rate / 1.2e6 - 1) < 0.05, f"{rate:.3g}")
    arrival = source.deliver(singles, ring, rng)
    lag_ns = (arrival * ring.tick - singles.time) * ring.lsb_ps / 1000
    check("delivery between 0.5 and 5 us", lag_ns.min() >= 500 and lag_ns.max() <= 5000,
          f"{lag_ns.min():.0f} to {lag_ns.max():.0f} ns")
    spaced = all(np.all(np.diff(arrival[singles.module == m]) >= 64) for m in range(ring.modules))
    check("each module delivers 64 cycles apart in time order", spaced)
    peak = np.median(singles.energy[singles.kind == source.TRUE]) / source.KEV
    check("photopeak near 511 keV", abs(peak - 511) < 10, f"{peak:.0f} keV")
    done(start)


# Loopback through check.py
def fabricate(folder, test, run, corrupt=None):
    """Write monitor files as a faultless block would, from the model's own prediction."""
    trace = run.trace

    def put(name, lines):
        with open(os.path.join(folder, name), "w") as handle:
            handle.write("\n".join(lines) + ("\n" if lines else ""))

    records = schedule_records(run)
    put("mon_reset.txt", [f"{s} {e}" for s, e in trace.resets.spans])
    put("mon_take.txt", [f"{c} {s} {w:032x}" for c, s, w in trace.takes])
    put("mon_sync.txt", [str(c) for c in trace.syncs])
    put("mon_sink.txt", [f"{c} {v}" for c, v in zip(trace.sink.cycles, trace.sink.values)])
    put("mon_record.txt", [f"{h} {w:064x}" for h, w in records])
    put("mon_end.txt", [f"cycles {test.cycles}", "status PASS"])
    put("mon_apb.txt", apb_lines(trace.apb.log, lambda access: 0))

    # Let the checker's own run fix the ranges, then pick one consistent timeline from them
    replay = checker_run(folder)
    picks = Timeline(replay)
    lines = apb_lines(trace.apb.log, picks.value)
    if corrupt:
        lines, records = corrupt(lines, records)
        put("mon_record.txt", [f"{h} {w:064x}" for h, w in records])
    put("mon_apb.txt", lines)


def apb_lines(log, counter):
    lines = []
    for access in log:
        if access.write:
            lines.append(f"{access.cycle} W {access.addr:03x} {access.data:08x} {access.strb:x} "
                         f"{access.expect_err}")
            continue
        if isinstance(access.expect, tuple):
            value = counter(access)
        elif access.rdata is not None:
            value = access.rdata
        else:
            value = (access.expect or 0) & ~access.unknown
            if access.poll is not None and access.unknown:
                value = access.expect | (access.unknown if access.poll[2] else 0)
        lines.append(f"{access.cycle} R {access.addr:03x} {value:08x} {access.expect_err}")
    return lines


def checker_run(folder):
    config = checker.read_config(folder)
    stimulus = checker.read_stimulus(folder)
    monitors = checker.read_monitors(folder)
    _, resets, takes, syncs, records, sink, seen = monitors
    accesses, _ = model.align_apb(stimulus[4], seen)
    trace = model.Trace(model.Resets(resets), sorted(takes, key=lambda t: (t[0], t[1])),
                        sorted(syncs), model.Levels(sink), model.ApbReplay(accesses), records,
                        int(config["cycles"]))
    return model.Model(Build.named(config["build"])).run(trace)


class Timeline:
    """One choice of internal event cycles inside the model's ranges, for fabricated counters."""
    EARLY = {"TAKEN", "DROP_BUFFER", "DROP_DISABLED", "DROP_REGION", "LATE", "EARLY", "ORDER",
             "NO_TIME", "ENERGY", "STORED", "DROPPED"}

    def __init__(self, run):
        self.run = run

    @staticmethod
    def late(low, high):
        return high if high < NEVER else low

    def value(self, access):
        _, name, stream, snapshot = access.expect
        if snapshot is None:
            return 0
        cycle, rst, _ = snapshot
        short = name
        for prefix in ("CNT_", "SNAP_"):
            if name.startswith(prefix):
                short = name[len(prefix):]
        if short == "HELD":
            return self.held(cycle, rst)
        if short == "OPEN_MEMBERS":
            return self.open(cycle, rst)
        table = self.run.counter_table.get((short, -1 if stream is None else stream))
        if table is None:
            return 0
        total = 0
        for low, high, event_rst, count in table.tolist():
            when = low if short in self.EARLY else self.late(low, high)
            if event_rst == rst and when <= cycle - 1:
                total += count
        return total

    def held(self, cycle, rst):
        total = 0
        for single in self.run.singles:
            if single.rst != rst or single.cycle > cycle - 1 or single.verdict in ("disabled",
                                                                                   "buffer"):
                continue
            if single.verdict == "stored":
                fate = self.late(single.merge_lo, single.merge_hi)
            else:
                fate = NEVER if single.fate_lo is None else single.fate_lo
            total += fate >= cycle
        return total

    def open(self, cycle, rst):
        total = 0
        for session in self.run.sessions:
            if session.rst != rst:
                continue
            grouped = set()
            for group in session.closed[0]:
                grouped.update(id(s) for s in group.members)
                if self.late(group.close_lo, group.close_hi) >= cycle:
                    total += sum(self.late(s.merge_lo, s.merge_hi) <= cycle - 1
                                 for s in group.members)
            total += sum(self.late(s.merge_lo, s.merge_hi) <= cycle - 1
                         for s in session.stored if id(s) not in grouped)
        return total


def schedule_records(run):
    """Return (cycle, word) for every predicted record, each kind in order, one per cycle,
    earliest deadline first."""
    sink = run.trace.sink
    build = run.build
    soonest = build.p_wait + 2 * build.tree_depth + 4
    queues = []
    for kind in (model.PROMPT, model.DELAYED):
        items = []
        for record in run.records[kind]:
            group = record.group
            if group.optional:
                continue
            due = record.deadline if record.applicable else group.estimate
            items.append((min(group.c0 + soonest, due), due, record))
        queues.append(items)
    out = []
    last = -1
    heads = [0, 0]
    while any(heads[k] < len(queues[k]) for k in (0, 1)):
        kind = min((k for k in (0, 1) if heads[k] < len(queues[k])),
                   key=lambda k: queues[k][heads[k]][1])
        want, _, record = queues[kind][heads[kind]]
        heads[kind] += 1
        cycle = max(want, last + 1)
        while not sink.at(cycle):
            cycle += 1

        # A reset before the record leaves loses it
        if run.trace.resets.next_start(record.group.opener.cycle) <= cycle:
            continue
        out.append((cycle, record.word))
        last = cycle
    return sorted(out)


def loop(name, build, corrupt=None):
    """Generate a case, fabricate its monitors and return check.py's verdict."""
    folder = os.path.join(SCRATCH, f"{name}_{build}")
    case = gen_tests.load_case(name)
    test = gen_tests.Test(name, Build.named(build), case.SEED)
    case.build(test)
    run = test.predict()
    test.write_folder(folder)
    fabricate(folder, test, run, corrupt)
    output = io.StringIO()
    with redirect_stdout(output):
        passed = checker.check(folder)
    return passed, output.getvalue()


def flip_record(lines, records):
    cycle, word = records[len(records) // 2]
    records[len(records) // 2] = (cycle, word ^ (1 << 70))
    return lines, records


def late_record(lines, records):
    cycle, word = records[0]
    records[0] = (cycle + 1000, word)
    return lines, sorted(records)


def early_record(lines, records):
    cycle, word = records[0]
    records[0] = (20, word)
    return lines, sorted(records)


def wrong_counter(lines, records):
    for index, line in enumerate(lines):
        words = line.split()
        if words[1] == "R" and words[2] == f"{REG['CNT_MERGED']:03x}":
            words[3] = f"{int(words[3], 16) + 1:08x}"
            lines[index] = " ".join(words)
            break
    return lines, records


def wrong_error(lines, records):
    for index, line in enumerate(lines):
        words = line.split()
        if words[1] == "W" and words[2] == f"{REG['CTRL']:03x}":
            words[5] = "1"
            lines[index] = " ".join(words)
            break
    return lines, records


def test_loopback():
    start = section("loopback through check.py")
    shutil.rmtree(SCRATCH, ignore_errors=True)
    os.makedirs(SCRATCH, exist_ok=True)
    for name, build in (("smoke", "default"), ("smoke", "small"), ("region_full", "odd"),
                        ("policies", "default"), ("snapshots", "small"), ("reset_mid", "default")):
        passed, output = loop(name, build)
        check(f"{name} at {build} passes", passed, "" if passed else output[-600:])
    for label, corrupt, reason in (("changed record bit", flip_record, "expected"),
                                   ("record past its bound", late_record, "latency bound"),
                                   ("record before its group can close", early_record,
                                    "before its group can close"),
                                   ("counter off by one", wrong_counter, "expected"),
                                   ("spurious pslverr", wrong_error, "pslverr")):
        passed, output = loop("smoke", "default", corrupt)
        check(f"{label} fails", not passed and reason in output, "" if reason in output else
              output[-600:])

    # A port that held a single shows as a take in the wrong cycle
    folder = os.path.join(SCRATCH, "smoke_default")
    path = os.path.join(folder, "mon_take.txt")
    with open(path) as handle:
        lines = handle.read().splitlines()
    words = lines[5].split()
    lines[5] = " ".join([str(int(words[0]) + 1)] + words[1:])
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    output = io.StringIO()
    with redirect_stdout(output):
        passed = checker.check(folder)
    check("held single fails", not passed)
    done(start)


def main():
    start = time.perf_counter()
    test_builds()
    test_extension()
    test_arbiter()
    test_groups()
    test_policies()
    test_record_fields()
    test_rules_and_registers()
    test_read_cycle()
    test_latency()
    test_general_bound()
    test_region()
    test_source()
    test_loopback()
    print(f"coin-model: took {time.perf_counter() - start:.1f} s")
    print(f"coin-model: {len(passes)} passed, {len(failures)} failed", flush=True)
    if failures:
        print("coin-model: FAIL " + ", ".join(failures))
        sys.exit(1)


if __name__ == "__main__":
    main()
