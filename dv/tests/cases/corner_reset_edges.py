"""Resets next to bursts, full queues and register writes."""

from collections import Counter

import thy_model
from thy_model import AUTO, PKG, REG, SKIP, SLVERR

SEED = 163
SPACING = 300
KCODE = 2
QUEUE = PKG["QUEUE_EVENTS"]
CREDITS = PKG["CREDITS"]
COUNTERS = thy_model.COUNTER_NAMES
ENABLE = 1 << PKG["CTRL_ENABLE"]
APPLY = 1 << PKG["CTRL_APPLY"]
LOAD_REQ = 1 << PKG["CTRL_LOAD_REQ"]
SNAPSHOT = 1 << PKG["CTRL_SNAPSHOT"]
LOAD_READY = 1 << PKG["STATUS_LOAD_READY"]
LIBRARY = PKG["REGION_LIB"]
CORR = PKG["REGION_CORR"]
OFFSET = PKG["REGION_OFFSET"]
CHANNEL = PKG["REGION_CHAN"]
UNMAPPED_WRITE = 0x020
UNMAPPED_READ = 0x06C
LONG_BURST = 255
CUT_BEATS = 40
OFFSET_SHIFT = 700
BURST_WORDS = 256


def burst_window(length):
    return thy_model.axi_window(length) + 1


class Plan:
    """Stimulus state shared by the segments."""

    def __init__(self, test):
        self.test = test
        self.params = test.params
        peak = test.photopeak()
        self.e_low = peak // 3
        self.e_high = peak * 2
        test.configure(kcode=KCODE, e_low=self.e_low, e_high=self.e_high)
        side = test.geometry.side
        box = (0.2 * side, 0.8 * side, 0.2 * side, 0.8 * side)
        self.frames = iter(test.light_frames(120, p_compton=0.0, xy_box=box))
        self.axi_free = 0
        self.resets = {}
        self.marks = {}

    # Ports
    def offer(self, cycle, beats):
        """Queue beats from ``cycle`` and return their commands."""
        commands = []
        for tdata, tuser, tlast in beats:
            commands.append(self.test.add(cycle, "BEAT", tdata, tuser, int(tlast)))
            cycle += 1
        return commands

    def frame(self):
        return next(self.frames).beats()

    def traffic(self, cycle, count, spacing=SPACING):
        for _ in range(count):
            self.offer(cycle, self.frame())
            cycle += spacing
        return cycle

    def apb(self, cycle, kind, address, data):
        cycle = max(cycle, self.test.apb_done)
        self.test.add(cycle, kind, address, data)
        return self.test._apb_cycle(cycle)

    def write(self, cycle, name, data):
        return self.apb(cycle, "APBW", REG[name], data)

    def read(self, cycle, name):
        return self.apb(cycle, "APBR", REG[name], AUTO)

    def control(self, cycle, value):
        return self.write(cycle, "CTRL", value)

    def snapshot(self, cycle):
        access = self.control(cycle, ENABLE | SNAPSHOT)
        for name in COUNTERS:
            access = self.read(access, name)
        return access

    def reenable(self, cycle):
        """Write the configuration again and apply it, return the APPLY access cycle."""
        access = self.write(cycle, "CFG_K", KCODE)
        access = self.write(access, "CFG_E_LOW", self.e_low)
        access = self.write(access, "CFG_E_HIGH", self.e_high)
        return self.control(access, ENABLE | APPLY)

    def burst_write(self, cycle, address, words, response=AUTO):
        cycle = max(cycle, self.axi_free)
        command = self.test.axi_write(cycle, address, words, response=response)
        self.axi_free = cycle + burst_window(len(words) - 1)
        return command

    def burst_read(self, cycle, address, length, response=AUTO, data=AUTO):
        cycle = max(cycle, self.axi_free)
        command = self.test.axi_read(cycle, address, length, response=response, data=data)
        self.axi_free = cycle + burst_window(length)
        return command

    def reset(self, name, cycle, length):
        """Reset from ``cycle`` and return the first cycle after it."""
        if cycle <= self.test.apb_done:
            raise AssertionError(f"{name}: reset in cycle {cycle} meets an APB transfer")
        self.test.reset(cycle, length)
        self.resets[name] = (cycle, length)
        return cycle + length

    def poll_ready(self, cycle):
        return self.test.poll(max(cycle, self.test.apb_done), "STATUS", LOAD_READY, LOAD_READY)

    def random_words(self, count, mask):
        return [int(word) & mask for word in self.test.rng.integers(0, 1 << 62, count)]

    def release_bound(self):
        params = self.params
        return CREDITS * (params.ii + params.sched_g + params.pass_len) + params.l1 + 100


def full_queue(plan, start):
    """One-cycle reset with records waiting, a full queue and a frame being dropped."""
    test = plan.test
    params = plan.params
    test.sink(start, 0)

    # Fill every credit and slot, then keep the queue full
    cycle = start
    for _ in range(QUEUE + CREDITS + 4):
        cycle = test.send(cycle, next(plan.frames))
    settle = cycle + plan.release_bound()
    cycle = plan.traffic(cycle + 50, (settle - cycle) // 150, 150)
    access = plan.snapshot(cycle)

    # Snapshot in the cycle before a reset that cuts a dropped frame
    dropped = plan.frame()
    first_beat = access + 20
    plan.offer(first_beat, dropped[:-3])
    reset = first_beat + params.beats - 3
    snapshot = plan.control(reset - 2, ENABLE | SNAPSHOT)
    if snapshot != reset - 1:
        raise AssertionError(f"SNAPSHOT access in cycle {snapshot}, planned for {reset - 1}")
    first = plan.reset("full queue", reset, 1)

    # Read status, the snapshot and the rest of the frame in the first cycle
    test.sink(first, 1)
    orphan = plan.offer(first, dropped[-3:])[0]
    access = plan.read(first, "STATUS")
    if access != first + 1:
        raise AssertionError(f"STATUS read from the first cycle taken in {access}")
    plan.read(first, "CNT_DROP_FULL")
    apply = plan.reenable(first)
    enabled = plan.offer(apply + 2, plan.frame())[0]
    plan.marks["full queue"] = {"orphan": orphan, "enabled": enabled}
    cycle = plan.traffic(apply + 2 + SPACING, 3)
    return plan.snapshot(cycle) + 20


def apply_edge(plan, start):
    """Reset in the cycle after an APPLY, then enable again in the first cycle."""
    test = plan.test
    params = plan.params

    # Apply a new k in the cycle before the reset, with an event in its search
    cycle = plan.traffic(start, 2)
    plan.offer(cycle, plan.frame())
    access = plan.write(cycle + params.beats + 40, "CFG_K", 4)
    apply = plan.control(access, ENABLE | APPLY)
    first = plan.reset("apply", apply + 1, 3)

    # Enable with the reset shadows and offer a frame in the first cycle
    access = plan.control(first, ENABLE | APPLY)
    if access != first + 1:
        raise AssertionError(f"CTRL write from the first cycle taken in {access}")
    disabled = plan.offer(first, plan.frame())[0]
    enabled = plan.offer(first + params.beats, plan.frame())[0]
    plan.read(access + 1, "ACTIVE")
    plan.read(access + 1, "CFG_K")
    plan.marks["apply"] = {"disabled": disabled, "enabled": enabled}
    cycle = plan.traffic(first + params.beats + SPACING, 2)
    access = plan.reenable(cycle)
    cycle = plan.traffic(access + 2, 3)
    return plan.snapshot(cycle) + 20


def access_cut(plan, start):
    """Reset in the access phase of a CTRL write with APPLY and SNAPSHOT."""
    test = plan.test
    cycle = plan.traffic(start, 2)

    # The testbench drops the access at the reset and offers it again from its setup phase
    reset = cycle + 40
    control = test.add(reset - 1, "APBW", REG["CTRL"], ENABLE | APPLY | SNAPSHOT)
    first = plan.reset("access cut", reset, 2)
    retried = first + 2
    test.apb_done = retried

    # Count an orphan before the retried snapshot, then meet the APPLY with a first beat
    orphan = plan.offer(first, plan.frame()[-1:])[0]
    enabled = plan.offer(retried + 2, plan.frame())[0]
    reads = []
    for name in ("CNT_ACCEPTED", "CNT_ERR_ORDER"):
        plan.read(retried, name)
        reads.append(test.commands[-1])
    plan.marks["access cut"] = {"control": control, "retry": retried, "orphan": orphan,
                                "enabled": enabled, "reads": reads}
    cycle = plan.traffic(retried + 2 + SPACING, 2)
    access = plan.reenable(cycle)
    cycle = plan.traffic(access + 2, 2)
    return plan.snapshot(cycle) + 20


def first_cycle_ports(plan, start):
    """Offer AW with AR, unmapped APB accesses and a resumed last beat in the first cycle."""
    test = plan.test
    params = plan.params

    # Cut a frame before its last beat while another searches
    cycle = plan.traffic(start, 2)
    plan.offer(cycle - SPACING + 60, plan.frame())
    cut = plan.frame()
    plan.offer(cycle, cut[:-1])
    first = plan.reset("first cycle", cycle + params.beats - 1, 2)

    # Offer every port at once
    orphan = plan.offer(first, cut[-1:])[0]
    write = test.axi_write(first, CORR, [0x0101], response=SLVERR)
    read = test.axi_read(first, CHANNEL, 1, response=SLVERR)
    plan.axi_free = first + burst_window(0) + burst_window(1)
    plan.marks["first cycle"] = {"orphan": orphan, "bursts": (write, read)}
    access = plan.apb(first, "APBW", UNMAPPED_WRITE, 0xFFFFFFFF)
    if access != first + 1:
        raise AssertionError(f"unmapped write from the first cycle taken in {access}")
    plan.apb(access, "APBR", UNMAPPED_READ, AUTO)
    plan.read(access, "CNT_ACCEPTED")

    # Enable once the refused bursts have finished
    access = plan.reenable(plan.axi_free)
    cycle = plan.traffic(access + 2, 3)
    return plan.snapshot(cycle) + 20


def load_drain(plan, start):
    """One-cycle reset while LOAD_REQ waits on a stalled sink."""
    test = plan.test
    params = plan.params
    test.sink(start, 0)
    cycle = start
    for _ in range(CREDITS + 3):
        cycle = test.send(cycle, next(plan.frames))
    request = plan.control(cycle + plan.release_bound(), ENABLE | LOAD_REQ)
    plan.offer(request + 5, plan.frame())
    first = plan.reset("load drain", request + 5 + params.beats + 10, 1)

    # Read status and offer a write burst in the first cycle
    test.sink(first, 1)
    plan.read(first, "STATUS")
    plan.read(first, "CTRL")
    refused = test.axi_write(first, CORR, [0x0202], response=SLVERR)
    plan.axi_free = first + burst_window(0)
    plan.marks["load drain"] = {"request": request, "burst": refused}
    return max(plan.axi_free, test.apb_done) + 20


def read_cut(plan, start):
    """Reset while an accepted read burst returns data."""
    test = plan.test
    request = plan.control(max(start, plan.axi_free), LOAD_REQ)
    ready = plan.poll_ready(request + 1)

    # Table contents are undefined after the last reset, so the data is not compared
    burst = plan.burst_read(ready + 1, LIBRARY, LONG_BURST, data=SKIP)
    first = plan.reset("read cut", burst.cycle + CUT_BEATS, 4)
    disabled = plan.offer(first, plan.frame())[0]
    plan.marks["read cut"] = {"burst": burst, "retry": first + 1, "disabled": disabled}
    plan.axi_free = first + 1 + burst_window(LONG_BURST)
    return max(plan.axi_free, test.apb_done) + 20


def write_cut(plan, start):
    """Reset while an accepted write burst is half taken."""
    test = plan.test
    request = plan.control(max(start, plan.axi_free), LOAD_REQ)
    ready = plan.poll_ready(request + 1)
    words = plan.random_words(LONG_BURST + 1, 0x3F3F)
    burst = plan.burst_write(ready + 1, CORR + 8 * 512, words)
    first = plan.reset("write cut", burst.cycle + CUT_BEATS, 2)
    plan.read(first, "STATUS")
    plan.marks["write cut"] = {"burst": burst, "retry": first + 1}
    plan.axi_free = first + 1 + burst_window(LONG_BURST)
    return max(plan.axi_free, test.apb_done) + 20


def reload(plan, start):
    """Load every table again, with new time offsets, and run events on them."""
    test = plan.test
    request = plan.control(max(start, plan.axi_free), LOAD_REQ)
    ready = plan.poll_ready(request + 1)

    # Write every table word in bursts that never cross 4 KB
    bursts = []
    for address, data, _ in test.tables.load_lines():
        if OFFSET <= address < CHANNEL:
            data = (data + OFFSET_SHIFT) & 0xFFFF
        start_new = not bursts or len(bursts[-1][1]) == BURST_WORDS or address % 0x1000 == 0 \
            or address != bursts[-1][0] + 8 * len(bursts[-1][1])
        if start_new:
            bursts.append((address, []))
        bursts[-1][1].append(data)
    for address, words in bursts:
        plan.burst_write(ready + 1, address, words, response=thy_model.OKAY)
    plan.burst_read(plan.axi_free, OFFSET, BURST_WORDS - 1)

    # Leave load mode and send events once the read has finished
    apply = plan.reenable(plan.axi_free)
    events = []
    cycle = apply + 2
    for _ in range(6):
        frame = next(plan.frames)
        events.append((plan.offer(cycle, frame.beats())[0], frame))
        cycle += SPACING
    plan.marks["reload"] = {"bursts": len(bursts), "frames": events}
    return plan.snapshot(cycle) + 20


SEGMENTS = (full_queue, apply_edge, access_cut, first_cycle_ports, load_drain, read_cut, write_cut,
            reload)


def build(test):
    plan = Plan(test)
    test.plan = plan
    test.sink(0, 1)
    cycle = 20
    for segment in SEGMENTS:
        cycle = segment(plan, cycle)
    test.end(cycle + 200)


def check(test, run):
    plan = test.plan
    by_first = {frame.first: frame for frame in run.frames}
    timeline = run.timeline

    def outcome(command):
        frame = by_first.get(command.done)
        return frame.outcome if frame else "no frame"

    def expect(condition, text):
        if not condition:
            raise AssertionError(text)

    # Full queue
    reset, _ = plan.resets["full queue"]
    slots, credits = timeline[reset - 1][:2]
    waiting = [frame for frame in run.frames if frame.outcome == "lost in reset"
               and frame.write is not None and frame.write < reset]
    dropped = Counter(frame.outcome for frame in run.frames if frame.first < reset)
    mark = plan.marks["full queue"]
    expect(slots == QUEUE and credits == CREDITS and len(waiting) == CREDITS,
           f"full queue: {slots} slots, {credits} credits, {len(waiting)} records waiting")
    expect(dropped["dropped full"] >= 2, f"full queue: {dropped['dropped full']} frames dropped")
    expect(outcome(mark["orphan"]) == "order (orphan)" and outcome(mark["enabled"]) == "output",
           f"full queue: {outcome(mark['orphan'])}, then {outcome(mark['enabled'])}")
    test.note(f"full queue: {slots} slots, {credits} records waiting, "
              f"{dropped['dropped full']} frames dropped full before the reset")

    # APPLY next to the reset
    mark = plan.marks["apply"]
    expect(outcome(mark["disabled"]) == "dropped disabled",
           f"apply: frame in the first cycle {outcome(mark['disabled'])}")
    enabled = by_first.get(mark["enabled"].done)
    expect(enabled is not None and enabled.outcome == "output" and enabled.config[1] == 0,
           "apply: the frame after the reset did not run with the reset k")

    # Access phase cut by the reset
    mark = plan.marks["access cut"]
    enabled = by_first.get(mark["enabled"].done)
    counts = [command.args[1] for command in mark["reads"]]
    expect(mark["control"].done == mark["retry"] and outcome(mark["orphan"]) == "order (orphan)",
           f"access cut: CTRL write taken in {mark['control'].done}")
    expect(counts == [1, 1] and enabled is not None and enabled.outcome == "output"
           and enabled.config[1] == 0,
           f"access cut: snapshot {counts}, frame two cycles after the write not enabled")

    # First-cycle ports
    mark = plan.marks["first cycle"]
    first = sum(plan.resets["first cycle"])
    write, read = mark["bursts"]
    expect(write.note == "load mode" and read.note == "load mode" and write.done == first + 1,
           f"first cycle: bursts {write.note} and {read.note}, AW taken in {write.done}")
    expect(outcome(mark["orphan"]) == "order (orphan)",
           f"first cycle: resumed last beat {outcome(mark['orphan'])}")

    # Load mode
    mark = plan.marks["load drain"]
    reset, _ = plan.resets["load drain"]
    ready = any(entry[3] for entry in timeline[mark["request"]:reset])
    expect(timeline[reset - 1][2] is True and not ready,
           "load drain: the gate was not set, or LOAD_READY rose, before the reset")
    expect(mark["burst"].note == "load mode", "load drain: first-cycle burst not refused")
    for name in ("read cut", "write cut"):
        burst = plan.marks[name]["burst"]
        expect(burst.done == plan.marks[name]["retry"] and burst.note == "load mode"
               and burst.args[5] == SLVERR,
               f"{name}: burst taken again in {burst.done} as {burst.note}")
    expect(outcome(plan.marks["read cut"]["disabled"]) == "dropped disabled",
           "read cut: frame in the first cycle not dropped")

    # Reloaded tables
    mark = plan.marks["reload"]
    records = moved = 0
    for command, event in mark["frames"]:
        frame = by_first[command.done]
        if frame.outcome != "output":
            continue
        records += 1
        before = thy_model.unpack_record(test.result(event)[0])
        after = thy_model.unpack_record(frame.record)
        if after["time_valid"] and after["time"] != before["time"]:
            moved += 1
    expect(records >= len(mark["frames"]) // 2 and moved,
           f"reload: {records} records, {moved} with the new offsets")
    lost = sum(1 for frame in run.frames if frame.outcome == "lost in reset")
    test.note(f"{len(plan.resets)} resets, {lost} frames lost in them, "
              f"{mark['bursts']} reload bursts, {moved} records on new offsets")
