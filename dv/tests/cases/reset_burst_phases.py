"""Resets in each load-port burst phase."""

import importlib.util
import os

from thy_model import AUTO, OKAY, SKIP, SLVERR

SEED = 173
KCODE = 1
LENGTH = 3
SPACING = 300
MARGIN = 8
LENGTHS = (1, 2, 1, 3, 1, 4)

_path = os.path.join(os.path.dirname(os.path.abspath(__file__)), "_reset_plan.py")
_spec = importlib.util.spec_from_file_location("reset_plan_shared", _path)
shared = importlib.util.module_from_spec(_spec)
_spec.loader.exec_module(shared)
window = shared.window

# Phases as (kind, phase, data beats, where the reset goes)
PHASES = [("AXIW", "address", None, "offer")]
PHASES += [("AXIW", "taken", None, "take")]
PHASES += [("AXIW", "data", beat, "beat") for beat in range(1, LENGTH + 1)]
PHASES += [("AXIW", "response", None, "before"), ("AXIW", "response", None, "at")]
PHASES += [("AXIR", "address", None, "offer"), ("AXIR", "taken", None, "take")]
PHASES += [("AXIR", "data", beat, "beat") for beat in range(LENGTH)]
PHASES += [("AXIR", "response", None, "before"), ("AXIR", "response", None, "at")]


def target(params, number, salt):
    """Return a burst address in the library, correction, offset or channel table by turns."""
    table = number % 4
    if table == 0:
        return shared.LIBRARY + params.pat_stride * ((17 * (number + 1) + salt) % params.lib_depth)
    if table == 1:
        return shared.CORR + 8 * (64 * (number + 1) + salt)
    if table == 2:
        return shared.OFFSET + 8 * 4 * ((8 * (number + 1) + salt) % (params.lib_depth // 4))
    return shared.CHANNEL + 8 * 4 * ((number + salt) % (params.n_ch // 4))


def burst_words(test):
    return [int(word) for word in test.rng.integers(0, 1 << 63, LENGTH + 1)]


def phase_name(kind, phase, beats, where):
    text = f"{'write' if kind == 'AXIW' else 'read'} {phase}"
    if beats is not None:
        text += f" {beats}"
    return text if phase != "response" else f"{text} {where}"


def cut_burst(plan, name, take, kind, phase, beats, where, address, words, length):
    """Queue a burst on an idle port and a reset in ``phase``, return (burst, reset cycle)."""
    test = plan.test
    options = {}

    # Hold the beat after the phase so that the reset lands before it
    if where == "offer":
        reset = take
    elif where == "take":
        reset = take + 1
        if kind == "AXIW":
            options["hold_beat"] = (0, take + 2 * MARGIN)
        else:
            options["hold_beat"] = (0, take + window(0) + MARGIN)
    elif where == "beat":
        if kind == "AXIW":
            held = take + window(beats - 1) + MARGIN
        else:
            held = take + window(beats) + MARGIN
        options["hold_beat"] = (beats, held)
        reset = held - 1
    else:
        held = take + window(LENGTH) + MARGIN
        options["hold_response"] = held
        reset = held - 1 if where == "before" else held

    # Name the phase for the testbench and queue the burst
    test.axi_cut(take, phase, beats)
    if kind == "AXIW":
        burst = plan.burst_write(take, address, words, **options)
    else:
        burst = plan.burst_read(take, address, length, data=SKIP if plan.undefined else AUTO,
                                **options)
    if burst.cycle != take:
        raise AssertionError(f"{name}: burst queued in {burst.cycle}, planned for {take}")
    return burst, reset


def after_reset(plan, name, reset, length, burst):
    """Reset, read STATUS from the first cycle and let the retried burst end."""
    first = plan.reset(name, reset, length)
    status = plan.read(first, "STATUS")
    plan.axi_free = first + 1 + window(LENGTH) + 1
    plan.marks[name] = {"burst": burst, "first": first, "status": status}
    return first


def refused_phases(plan, start):
    """Cut bursts taken outside load mode, with events in flight and a frame cut by each reset."""
    test = plan.test
    params = plan.params
    cycle = start
    plan.targets = []

    # Aim the bursts at each table in turn, at words no other burst touches
    for number, (kind, phase, beats, where) in enumerate(PHASES):
        name = "refused " + phase_name(kind, phase, beats, where)
        length = LENGTHS[number % len(LENGTHS)]

        # Search an event and open a frame that the reset cuts
        plan.traffic(cycle, 1, SPACING)
        take = max(cycle + params.sched_p + params.beats + 20, plan.axi_free)
        address = target(params, number, 0)
        words = burst_words(test)
        burst, reset = cut_burst(plan, name, take, kind, phase, beats, where, address, words,
                                 LENGTH)
        if kind == "AXIW":
            plan.targets.append(address)
        cut = plan.take_frames(1)[0].beats()
        plan.offer(reset - 3, cut[:3])
        first = after_reset(plan, name, reset, length, burst)

        # The rest of the cut frame arrives after the reset as an orphan
        orphan = plan.offer(first, cut[3:])
        apply = plan.reenable(first + 2)
        enabled = plan.traffic(max(apply + 2, plan.beat_free), 1, SPACING)[0]
        plan.marks[name].update(orphan=orphan, enabled=enabled)
        cycle = max(enabled.cycle + max(SPACING, params.l1 + 60), plan.axi_free)
    return cycle


def read_back(plan, start):
    """Read the words the refused writes aimed at, then leave load mode."""
    take = plan.load_mode(start)
    reads = [plan.burst_read(take, address, LENGTH) for address in plan.targets]
    plan.marks["read back"] = reads
    access = plan.control(plan.axi_free, shared.ENABLE)
    return access + 20


def accepted_phases(plan, start):
    """Cut bursts taken in load mode, which leave the tables undefined."""
    test = plan.test
    cycle = start
    for number, (kind, phase, beats, where) in enumerate(PHASES):
        name = "accepted " + phase_name(kind, phase, beats, where)
        length = LENGTHS[(number + 3) % len(LENGTHS)]
        take = plan.load_mode(cycle)
        address = target(plan.params, number, 1)
        words = burst_words(test)
        burst, reset = cut_burst(plan, name, take, kind, phase, beats, where, address, words,
                                 LENGTH)
        plan.undefined = True
        first = after_reset(plan, name, reset, length, burst)
        cycle = max(first + 20, plan.axi_free)
    return cycle


def double_reset(plan, start, kind):
    """Cut an accepted burst, then reset again after one cycle with rst_n high.

    The retry is offered in that one cycle, which is the first after the first reset, and the
    second reset cuts it before the port may take it.
    """
    test = plan.test
    name = f"double reset {'write' if kind == 'AXIW' else 'read'}"
    take = plan.load_mode(start)
    burst, reset = cut_burst(plan, name, take, kind, "data", 2, "beat",
                             target(plan.params, 0, 2), burst_words(test), LENGTH)
    plan.undefined = True
    first = plan.reset(name, reset, 1)
    second = plan.reset(name + " again", first + 1, 1)
    status = plan.read(second, "STATUS")
    plan.axi_free = second + 1 + window(LENGTH) + 1
    plan.marks[name] = {"burst": burst, "first": second, "status": status}
    plan.marks[name + " again"] = plan.marks[name]
    return max(second + 20, plan.axi_free)


def reload_and_run(plan, start):
    """Load every table with new contents, read some back and run events on them."""
    end = plan.reload(start, 1)
    plan.undefined = False
    reads = [plan.burst_read(end, shared.CORR + 8 * 64 * (number + 1), LENGTH)
             for number in range(4)]
    reads.append(plan.burst_read(end, shared.OFFSET, 63))
    reads.append(plan.burst_read(end, shared.LIBRARY, 63))
    apply = plan.reenable(plan.axi_free)
    firsts = plan.traffic(apply + 2, 6, SPACING)
    plan.marks["reload"] = {"reads": reads, "frames": firsts}
    return plan.snapshot(firsts[-1].cycle + SPACING) + 20


def build(test):
    plan = shared.Plan(test, KCODE, 80)
    plan.undefined = False
    test.plan = plan
    test.sink(0, 1)
    test.axi_retry(0, "first")
    firsts = plan.traffic(20, 3, SPACING)
    cycle = refused_phases(plan, firsts[-1].cycle + SPACING)
    cycle = read_back(plan, cycle)
    cycle = plan.snapshot(cycle) + 20
    cycle = accepted_phases(plan, cycle)
    cycle = double_reset(plan, cycle, "AXIW")
    cycle = double_reset(plan, cycle, "AXIR")
    cycle = reload_and_run(plan, cycle)
    test.end(cycle + 200)


def check(test, run):
    plan = test.plan
    marks = plan.marks
    outcome, by_first = shared.outcome_of(run)
    timeline = run.timeline
    cut = {burst_cycle: reset for reset, _, burst_cycle in run.block.cut_bursts}

    def expect(condition, text):
        if not condition:
            raise AssertionError(text)

    # Every cut burst is offered again in the first cycle, taken in the second and refused
    for name, (reset, length) in plan.resets.items():
        mark = marks[name]
        burst = mark["burst"]
        first = mark["first"]
        gate = timeline[reset - 1][2]
        in_load_mode = not name.startswith("refused") and not name.endswith("again")
        expect(gate is in_load_mode,
               f"{name}: load gate {gate} in the cycle before the reset")
        expect(burst.done == first + 1 and burst.note == "load mode" and burst.args[5] == SLVERR,
               f"{name}: burst taken in {burst.done} as {burst.note}, first cycle {first}")
        offered_in_reset = burst.cycle == reset
        expect(offered_in_reset or name.endswith("again") or cut.get(burst.cycle) == reset,
               f"{name}: burst not cut by the reset in cycle {reset}")
        status = mark["status"].args[1]
        expect(status & (shared.LOAD_READY | shared.LOAD_GATE) == 0,
               f"{name}: STATUS {status:x} after the reset")
        if "orphan" in mark:
            expect(outcome(mark["orphan"]) == "order (orphan)",
                   f"{name}: rest of the cut frame {outcome(mark['orphan'])}")
            expect(outcome(mark["enabled"]) in ("output", "energy reject"),
                   f"{name}: frame after the reset {outcome(mark['enabled'])}")

    # Refused writes changed nothing
    for read in marks["read back"]:
        expect(read.note == "accepted" and read.args[5] == OKAY, "read back refused")
    lost = sum(1 for frame in run.frames if frame.outcome == "lost in reset")
    records = sum(1 for command in marks["reload"]["frames"] if outcome(command) == "output")
    expect(records >= 4, f"reload: {records} records after the reload")
    expect(lost >= len(PHASES) // 2, f"only {lost} frames lost in the resets")
    test.note(f"{len(plan.resets)} resets, {len(cut)} bursts cut after their take, "
              f"{lost} frames lost, {len(marks['read back'])} refused writes read back, "
              f"{records} records after the reload")
