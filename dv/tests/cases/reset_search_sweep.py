"""Resets across a search."""

import importlib.util
import os

from thy_model import PKG, SLVERR

SEED = 179
KCODES = (1, 3, 0, 2, 4)
LENGTHS = (1, 2, 3)
SPACING = 300
BURSTS = 3
CANDIDATES = 600
CREDITS = PKG["CREDITS"]

_path = os.path.join(os.path.dirname(os.path.abspath(__file__)), "_reset_plan.py")
_spec = importlib.util.spec_from_file_location("reset_plan_shared", _path)
shared = importlib.util.module_from_spec(_spec)
_spec.loader.exec_module(shared)
window = shared.window


class Sweep:
    """Reset bookkeeping of the case on top of the shared plan."""

    def __init__(self, test):
        self.plan = shared.Plan(test, KCODES[0], 160)
        self.test = test
        self.params = test.params
        self.variant = 0
        self.tables = {0: test.tables}
        self.count = 0

        # Frames from the whole module, rims included, feed the re-centered segments
        self.spread = test.light_frames(CANDIDATES, p_compton=0.0)

    def tables_now(self):
        if self.variant not in self.tables:
            self.tables[self.variant] = self.plan.variant_tables(self.variant)
        return self.tables[self.variant]

    def accepted(self, frame):
        """Return the model search of a frame on the current tables, or None if rejected."""
        plan = self.plan
        tables = self.tables_now()
        energy = self.test.energy(frame, tables)
        if energy == 0 or not plan.e_low <= energy <= plan.e_high:
            return None
        found = self.test.result(frame, kcode=plan.kcode, tables=tables)
        return None if found is None else found[1]

    def pick(self, recentered):
        """Take a frame that is accepted, and re-centered when asked."""
        pool = self.spread if recentered else self.plan.frames
        for index, frame in enumerate(pool):
            result = self.accepted(frame)
            if result is not None and result.recentered == recentered:
                pool.pop(index)
                return frame, result
        raise RuntimeError(f"no accepted frame with re-centering {recentered}")

    def event_of(self, command, release=None):
        """Return the model event whose first beat is ``command``, from the stimulus so far.

        A stalled sink is released in cycle ``release`` for this prediction only, so the model
        drains.
        """
        test = self.test
        if release is not None:
            test.sink(release, 1)
            extra = test.commands.pop()
        run = test.predict() if release is None else self.predict_with(extra)
        index = next(number for number, other in enumerate(self.test.commands)
                     if other is command)
        for frame in run.frames:
            if frame.first == run.commands[index].done:
                return frame, run
        raise AssertionError(f"no frame starts with the beat of cycle {command.cycle}")

    def predict_with(self, extra):
        self.test.commands.append(extra)
        try:
            return self.test.predict()
        finally:
            self.test.commands.remove(extra)

    def reset(self, name, cycle, what):
        """Reset in ``cycle``, offer a write and a STATUS read from the first cycle after."""
        plan = self.plan
        test = self.test
        length = LENGTHS[self.count % len(LENGTHS)]
        self.count += 1
        first = plan.reset(name, cycle, length)
        if plan.axi_free > first:
            raise AssertionError(f"{name}: load port busy in the first cycle after the reset")
        stray = test.axi_write(first, shared.CORR + 8 * (64 * self.count + 5),
                               [0x0505 + self.count], response=SLVERR)
        plan.axi_free = first + 1 + window(0) + 1
        status = plan.read(first, "STATUS")
        plan.marks[name] = {"what": what, "first": first, "stray": stray, "status": status}
        return first

    def recover(self, name, first):
        """Configure, reload every table with the next variant and run events on them."""
        plan = self.plan
        test = self.test

        # Release the sink and configure with the next k
        test.sink(first, 1)
        kcode = KCODES[self.count % len(KCODES)]
        apply = plan.reenable(first + 2, kcode)

        # Reload the other variant so a lost write shows in the records
        self.variant ^= 1
        end = plan.reload(apply + 2, self.variant)
        check = plan.burst_read(end, shared.OFFSET, 31)
        access = plan.control(plan.axi_free, shared.ENABLE)
        firsts = plan.traffic(max(access + 2, plan.beat_free), BURSTS, SPACING)
        plan.marks[name].update(kcode=kcode, check=check, frames=firsts)
        return plan.snapshot(firsts[-1].cycle + SPACING) + 20


def first_pass(sweep, start, name, offset):
    """Reset ``offset`` cycles after the launch of an event, with two more queued behind it."""
    plan = sweep.plan
    params = sweep.params
    frame, _ = sweep.pick(False)
    target = plan.offer(start, frame.beats())
    for _ in range(2):
        plan.offer(plan.beat_free + 10, sweep.pick(False)[0].beats())
    event, _ = sweep.event_of(target)
    reset = event.launch + offset
    first = sweep.reset(name, reset, "first pass")
    plan.marks[name].update(target=target, launch=event.launch, decision=event.decision,
                            offset=offset)
    return sweep.recover(name, first)


def second_pass(sweep, start, name, where):
    """Reset in the re-centered pass of an event, at ``where`` of it."""
    plan = sweep.plan
    params = sweep.params
    frame, result = sweep.pick(True)
    target = plan.offer(start, frame.beats())
    event, _ = sweep.event_of(target)
    decision = event.decision
    repass = event.search.repass
    reset = {"start": decision + 1, "middle": decision + 1 + repass // 2,
             "end": decision + repass, "decision": decision + repass + params.sched_g}[where]
    first = sweep.reset(name, reset, "re-centered pass")
    plan.marks[name].update(target=target, launch=event.launch, decision=decision, repass=repass,
                            recentered=event.search.recentered)
    return sweep.recover(name, first)


def fifo_full(sweep, start, name, release):
    """Reset with every credit held by a record on a stalled sink and the queue holding more.

    With ``release`` the sink takes one record in the cycle before the reset.
    """
    plan = sweep.plan
    test = sweep.test
    test.sink(start, 0)

    # Fill every credit, then queue three more events
    firsts = []
    cycle = start + 1
    for _ in range(CREDITS + 3):
        firsts.append(plan.offer(cycle, sweep.pick(False)[0].beats()))
        cycle = plan.beat_free + 5

    # Reset well after the fourth record has filled the output FIFO
    last, _ = sweep.event_of(firsts[CREDITS - 1], plan.beat_free + 20000)
    full = last.write + 20
    reset = full + 40
    if release:
        test.sink(reset - 1, 1)
    first = sweep.reset(name, reset, "output FIFO full")
    plan.marks[name].update(full=full, release=release)
    return sweep.recover(name, first)


def drain_wait(sweep, start, name, gap):
    """Reset while LOAD_REQ waits for records that a stalled sink holds back."""
    plan = sweep.plan
    test = sweep.test
    test.sink(start, 0)

    # Hold records on the stalled sink, then request load mode and offer a frame it drops
    cycle = start + 1
    for _ in range(CREDITS + 2):
        plan.offer(cycle, sweep.pick(False)[0].beats())
        cycle = plan.beat_free + 5
    request = plan.control(plan.beat_free + sweep.params.l1, shared.ENABLE | shared.LOAD_REQ)
    dropped = plan.offer(request + 3, sweep.pick(False)[0].beats())
    first = sweep.reset(name, plan.beat_free + gap, "load drain")
    plan.marks[name].update(request=request, dropped=dropped)
    return sweep.recover(name, first)


def build(test):
    sweep = Sweep(test)
    test.sweep = sweep
    plan = sweep.plan
    params = sweep.params
    test.sink(0, 1)
    firsts = plan.traffic(20, 3, SPACING)
    cycle = firsts[-1].cycle + SPACING

    # Points of a first pass, from its launch to the record write
    last = params.pass_len - 1
    for offset in (0, 1, params.pass_len // 2, last, last + params.sched_g,
                   last + params.sched_g + 2):
        cycle = first_pass(sweep, cycle, f"first pass +{offset}", offset)

    # Points of a re-centered pass
    for where in ("start", "middle", "end", "decision"):
        cycle = second_pass(sweep, cycle, f"re-centered {where}", where)

    # Stalled sink and load drain
    cycle = fifo_full(sweep, cycle, "FIFO full", False)
    cycle = fifo_full(sweep, cycle, "FIFO full, record taken", True)
    cycle = drain_wait(sweep, cycle, "drain waiting", 30)
    cycle = drain_wait(sweep, cycle, "drain waiting, frame dropped", -4)
    test.end(cycle + 200)


def check(test, run):
    sweep = test.sweep
    plan = sweep.plan
    params = sweep.params
    timeline = run.timeline
    outcome, by_first = shared.outcome_of(run)

    def expect(condition, text):
        if not condition:
            raise AssertionError(text)

    records = 0
    for name, (reset, _) in plan.resets.items():
        mark = plan.marks[name]
        slots, credits, gate, load_ready = timeline[reset - 1][:4]
        what = mark["what"]

        # The reset meets the state the segment aims at
        if what == "first pass":
            event = by_first[mark["target"].done]
            expect(mark["launch"] <= reset <= mark["decision"] + 2
                   and event.outcome == "lost in reset"
                   and (event.launch is None) == (reset == mark["launch"]),
                   f"{name}: reset {reset}, launch {event.launch}, outcome {event.outcome}")
        elif what == "re-centered pass":
            event = by_first[mark["target"].done]
            expect(mark["recentered"] and event.decision < reset
                   <= event.decision + mark["repass"] + params.sched_g
                   and event.outcome == "lost in reset",
                   f"{name}: reset {reset} outside the re-centered pass of {event.decision}")
        elif what == "output FIFO full":
            expect(credits == CREDITS and slots > 0 and gate is False,
                   f"{name}: {credits} credits and {slots} slots before the reset")
        else:
            expect(gate is True and not load_ready and credits > 0,
                   f"{name}: gate {gate}, LOAD_READY {load_ready}, {credits} credits")

        # First-cycle accesses, reload and traffic
        stray = mark["stray"]
        expect(stray.done == mark["first"] + 1 and stray.note == "load mode",
               f"{name}: first-cycle write taken in {stray.done} as {stray.note}")
        status = mark["status"].args[1]
        expect(status & (shared.LOAD_READY | shared.LOAD_GATE | 0x1F00) == 0,
               f"{name}: STATUS {status:x} after the reset")
        expect(mark["check"].note == "accepted", f"{name}: read after the reload refused")
        taken = [outcome(command) for command in mark["frames"]]
        expect(taken.count("output") >= 2, f"{name}: frames after the reload {taken}")
        records += taken.count("output")

    lost = sum(1 for frame in run.frames if frame.outcome == "lost in reset")
    test.note(f"{len(plan.resets)} resets, {lost} frames lost in them, {plan.reloads} reloads, "
              f"{records} records after the reloads")
