"""Resets and requests next to the end of a load-port burst."""

from collections import Counter

import thy_model
from thy_model import AUTO, OKAY, PKG, REG, SLVERR

SEED = 167
SPACING = 300
KCODE = 2
COUNTERS = thy_model.COUNTER_NAMES
ENABLE = 1 << PKG["CTRL_ENABLE"]
APPLY = 1 << PKG["CTRL_APPLY"]
LOAD_REQ = 1 << PKG["CTRL_LOAD_REQ"]
SNAPSHOT = 1 << PKG["CTRL_SNAPSHOT"]
LOAD_READY = 1 << PKG["STATUS_LOAD_READY"]
LOAD_GATE = 1 << PKG["STATUS_LOAD_GATE"]
CORR = PKG["REGION_CORR"]
OFFSET = PKG["REGION_OFFSET"]
CHANNEL = PKG["REGION_CHAN"]
BLOCK = 256
LONG_BURST = 255
SHORT_BURST = 31
OFFSET_SPREAD = 3000
SKEW_SPREAD = 400
BURST_WORDS = 256

window = thy_model.axi_window


def response_hold(take, length):
    """Return the first cycle in which the response of a burst taken in ``take`` can be held."""
    return take + window(length) + 1


def beat_hold(take, beat):
    """Return the first cycle from which W beat ``beat`` of a burst taken in ``take`` can be held."""
    return take + window(beat - 1) + 1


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
        self.frames = test.light_frames(160, p_compton=0.0, xy_box=box)
        self.axi_free = 0
        self.beat_free = 0
        self.resets = {}
        self.marks = {}

    # Ports
    def offer(self, cycle, beats):
        """Queue beats from ``cycle`` and return the command of the first."""
        cycle = max(cycle, self.beat_free)
        first = None
        for tdata, tuser, tlast in beats:
            command = self.test.add(cycle, "BEAT", tdata, tuser, int(tlast))
            first = first or command
            cycle += 1
        self.beat_free = cycle
        return first

    def traffic(self, cycle, frames):
        """Send ``frames`` from ``cycle`` one SPACING apart and return their first beats."""
        firsts = []
        for frame in frames:
            firsts.append(self.offer(cycle, frame.beats()))
            cycle = firsts[-1].cycle + SPACING
        return firsts

    def apb(self, cycle, kind, address, data):
        cycle = max(cycle, self.test.apb_done)
        self.test.add(cycle, kind, address, data)
        return self.test._apb_cycle(cycle)

    def write(self, cycle, name, data):
        return self.apb(cycle, "APBW", REG[name], data)

    def read(self, cycle, name):
        """Queue a read and return its command."""
        self.apb(cycle, "APBR", REG[name], AUTO)
        return self.test.commands[-1]

    def control(self, cycle, value):
        return self.write(cycle, "CTRL", value)

    def reenable(self, cycle):
        """Write the configuration again and apply it, return the APPLY access cycle."""
        access = self.write(cycle, "CFG_K", KCODE)
        access = self.write(access, "CFG_E_LOW", self.e_low)
        access = self.write(access, "CFG_E_HIGH", self.e_high)
        return self.control(access, ENABLE | APPLY)

    def snapshot(self, cycle):
        access = self.control(cycle, ENABLE | SNAPSHOT)
        for name in COUNTERS:
            access = self.apb(access, "APBR", REG[name], AUTO)
        return access

    def load_mode(self, cycle):
        """Set LOAD_REQ and return the cycle after LOAD_READY was read as 1."""
        request = self.control(max(cycle, self.axi_free, self.beat_free), ENABLE | LOAD_REQ)
        return self.test.poll(request + 1, "STATUS", LOAD_READY, LOAD_READY) + 1

    def burst_write(self, cycle, address, words, **options):
        """Queue a write burst on an idle port, taken in its own cycle."""
        cycle = max(cycle, self.axi_free)
        command = self.test.axi_write(cycle, address, words, **options)
        self.axi_free = self.burst_end(cycle, len(words) - 1, options) + 1
        return command

    def burst_read(self, cycle, address, length, **options):
        cycle = max(cycle, self.axi_free)
        command = self.test.axi_read(cycle, address, length, **options)
        self.axi_free = self.burst_end(cycle, length, options) + 1
        return command

    def burst_end(self, take, length, options):
        """Return the last cycle the burst may end in, exact for a held response."""
        if options.get("hold_response") is not None:
            return options["hold_response"]
        end = take + window(length)
        if options.get("hold_beat") is not None:
            beat, start = options["hold_beat"]
            end = max(end, start + window(length - beat))
        return end

    def reset(self, name, cycle, length):
        """Reset from ``cycle`` and return the first cycle after it."""
        if cycle <= self.test.apb_done:
            raise AssertionError(f"{name}: reset in cycle {cycle} meets an APB transfer")
        self.test.reset(cycle, length)
        self.resets[name] = (cycle, length)
        self.beat_free = max(self.beat_free, cycle + length)
        return cycle + length

    # Table contents
    def offset_words(self):
        return [int(value) & 0xFFFF for value in
                self.test.rng.integers(-OFFSET_SPREAD, OFFSET_SPREAD + 1, BLOCK)]

    def skew_words(self, tables):
        """Return channel words with new skews and the other fields kept."""
        words = []
        for channel in range(self.params.n_ch):
            word = tables.read_word(CHANNEL + 8 * channel) & ~(0xFFFF << 48)
            skew = int(self.test.rng.integers(-SKEW_SPREAD, SKEW_SPREAD + 1)) & 0xFFFF
            words.append(word | skew << 48)
        return words

    def pick_block(self, count):
        """Return the offset block that holds the nearest pattern of most frames, and ``count`` of them."""
        nearest = {}
        for frame in self.frames:
            found = self.test.result(frame)
            if found is not None:
                nearest.setdefault(found[1].nearest // BLOCK, []).append(frame)
        block = max(nearest, key=lambda key: len(nearest[key]))
        chosen = nearest[block][:count]
        self.frames = [frame for frame in self.frames if all(frame is not other for other in chosen)]
        return block, chosen

    def take_frames(self, count):
        taken, self.frames = self.frames[:count], self.frames[count:]
        return taken


def baseline(plan, start):
    """Events on the setup tables."""
    firsts = plan.traffic(start, plan.take_frames(3))
    return firsts[-1].cycle + SPACING


def response_seen(plan, start):
    """Reset in the cycle after the B response of a burst that outlived LOAD_REQ."""
    block, chosen = plan.pick_block(8)
    take = plan.load_mode(start)
    held = response_hold(take, BLOCK - 1)
    burst = plan.burst_write(take, OFFSET + 8 * BLOCK * block, plan.offset_words(),
                             hold_response=held)

    # Clear LOAD_REQ early, the burst holds the gate to its response
    clear = plan.control(take + 2, ENABLE)
    dropped = plan.offer(clear + 10, plan.take_frames(1)[0].beats())
    status = plan.read(held - 1, "STATUS")
    first = plan.reset("response seen", held + 1, 3)

    # Run events whose nearest pattern takes its offset from the burst
    apply = plan.reenable(first)
    firsts = plan.traffic(apply + 2, chosen)
    plan.marks["response seen"] = {"burst": burst, "held": held, "dropped": dropped,
                                   "status": status, "frames": list(zip(firsts, chosen)),
                                   "block": block}
    return firsts[-1].cycle + SPACING


def read_seen(plan, start):
    """Reset in the cycle after the last R beat of a burst that outlived LOAD_REQ."""
    block = plan.marks["response seen"]["block"]
    take = plan.load_mode(start)
    held = response_hold(take, BLOCK - 1)
    burst = plan.burst_read(take, OFFSET + 8 * BLOCK * block, BLOCK - 1, hold_response=held)
    plan.control(take + 2, ENABLE)
    first = plan.reset("read seen", held + 1, 2)
    apply = plan.reenable(first)
    firsts = plan.traffic(apply + 2, plan.take_frames(2))
    plan.marks["read seen"] = {"burst": burst, "held": held}
    return firsts[-1].cycle + SPACING


def back_to_back(plan, start):
    """Take a burst in the cycle after the last response, and a frame in the cycle after that."""
    test = plan.test
    block = plan.marks["response seen"]["block"]
    take = plan.load_mode(start)
    first_end = response_hold(take, BLOCK - 1)
    first = plan.burst_write(take, OFFSET + 8 * BLOCK * block, plan.offset_words(),
                             hold_response=first_end)
    plan.control(take + 2, ENABLE)

    # LOAD_READY falls one cycle after the gate, so the next burst is accepted and holds the gate
    length = plan.params.n_ch - 1
    second_end = response_hold(first_end + 1, length)
    second = plan.burst_write(first_end + 1, CHANNEL, plan.skew_words(test.tables),
                              hold_response=second_end)

    # A one-beat frame meets the gate, the next frame opens in the cycle it falls
    frame = plan.take_frames(1)[0].beats()
    tdata, tuser, _ = frame[0]
    plan.beat_free = max(plan.beat_free, second_end)
    dropped = plan.offer(second_end, [(tdata, tuser, 1)])
    opened = plan.offer(second_end + 1, plan.take_frames(1)[0].beats())
    status = plan.read(second_end, "STATUS")
    stray = plan.burst_read(second_end + 2, OFFSET, SHORT_BURST)
    firsts = plan.traffic(opened.cycle + SPACING, plan.take_frames(4))
    plan.marks["back to back"] = {"first": first, "second": second, "end": second_end,
                                  "dropped": dropped, "opened": opened, "status": status,
                                  "stray": stray}
    return max(firsts[-1].cycle + SPACING, plan.axi_free)


def read_cut(plan, start):
    """Reset in the cycle the last R beat of an accepted read would be taken."""
    take = plan.load_mode(start)
    held = response_hold(take, SHORT_BURST)
    burst = plan.burst_read(take, CORR + 8 * 64, SHORT_BURST, hold_response=held)
    first = plan.reset("read cut", held, 2)
    plan.axi_free = first + 1 + window(SHORT_BURST) + 1
    plan.marks["read cut"] = {"burst": burst, "retry": first + 1}
    return plan.axi_free


def response_load_mode(plan, start):
    """Reset in the cycle after the B response with LOAD_REQ still set."""
    take = plan.load_mode(start)
    held = response_hold(take, SHORT_BURST)
    words = [int(word) & 0x3F3F for word in plan.test.rng.integers(0, 1 << 16, SHORT_BURST + 1)]
    burst = plan.burst_write(take, CORR + 8 * 128, words, hold_response=held)
    first = plan.reset("response in load mode", held + 1, 2)
    plan.marks["response in load mode"] = {"burst": burst}
    return first + 20


def last_beat_cut(plan, start, name, back, clear):
    """Reset in the cycle the W beat ``back`` beats before the last is first offered."""
    take = plan.load_mode(start)
    beat = LONG_BURST - back
    held = beat_hold(take, beat)
    words = [int(word) & 0x3F3F for word in plan.test.rng.integers(0, 1 << 16, LONG_BURST + 1)]
    burst = plan.burst_write(take, CORR + 8 * 512, words, hold_beat=(beat, held))
    if clear:
        plan.control(take + 2, ENABLE)
    first = plan.reset(name, held, 2)
    plan.axi_free = first + 1 + window(LONG_BURST) + 1
    plan.marks[name] = {"burst": burst, "retry": first + 1, "beat": beat}
    return plan.axi_free


def response_cut(plan, start):
    """Reset in the cycle the B response of a burst that outlived LOAD_REQ would be taken."""
    take = plan.load_mode(start)
    held = response_hold(take, LONG_BURST)
    words = [int(word) & 0x3F3F for word in plan.test.rng.integers(0, 1 << 16, LONG_BURST + 1)]
    burst = plan.burst_write(take, CORR + 8 * 1024, words, hold_response=held)
    plan.control(take + 2, ENABLE)
    status = plan.read(held - 2, "STATUS")
    first = plan.reset("response cut", held, 3)
    plan.axi_free = first + 1 + window(LONG_BURST) + 1
    plan.marks["response cut"] = {"burst": burst, "retry": first + 1, "status": status}
    return plan.axi_free


def reload(plan, start):
    """Load every table again and run events on them."""
    test = plan.test
    take = plan.load_mode(start)
    bursts = []
    for address, data, _ in test.tables.load_lines():
        start_new = not bursts or len(bursts[-1][1]) == BURST_WORDS or address % 0x1000 == 0 \
            or address != bursts[-1][0] + 8 * len(bursts[-1][1])
        if start_new:
            bursts.append((address, []))
        bursts[-1][1].append(data)
    for address, words in bursts:
        plan.burst_write(take, address, words, response=OKAY)
    apply = plan.reenable(plan.axi_free)
    firsts = plan.traffic(apply + 2, plan.take_frames(6))
    plan.marks["reload"] = {"bursts": len(bursts), "frames": firsts}
    return plan.snapshot(firsts[-1].cycle + SPACING) + 20


SEGMENTS = (baseline, response_seen, read_seen, back_to_back, read_cut, response_load_mode,
            lambda plan, start: last_beat_cut(plan, start, "last beat cut", 0, False),
            lambda plan, start: last_beat_cut(plan, start, "second last beat cut", 1, True),
            response_cut, reload)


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
    marks = plan.marks
    by_first = {frame.first: frame for frame in run.frames}
    cut = {burst_cycle: reset for reset, _, burst_cycle in run.block.cut_bursts}

    def outcome(command):
        frame = by_first.get(command.done)
        return frame.outcome if frame else "no frame"

    def expect(condition, text):
        if not condition:
            raise AssertionError(text)

    # Response seen, then the reset
    mark = marks["response seen"]
    burst = mark["burst"]
    expect(burst.note == "accepted" and burst.args[5] == OKAY and burst.cycle not in cut
           and burst.end == mark["held"], f"response seen: burst {burst.note}, end {burst.end}")
    expect(mark["status"].done == mark["held"] and mark["status"].args[1] & LOAD_GATE,
           "response seen: gate not set in the response cycle")
    expect(outcome(mark["dropped"]) == "dropped load", "response seen: frame not dropped")
    moved = 0
    for command, frame in mark["frames"]:
        event = by_first[command.done]
        if event.outcome != "output":
            continue
        before = thy_model.unpack_record(test.result(frame)[0])
        after = thy_model.unpack_record(event.record)
        if after["time_valid"] and after["time"] != before["time"]:
            moved += 1
    expect(moved >= len(mark["frames"]) // 2, f"response seen: {moved} records on new offsets")

    # Last R beat seen, then the reset
    mark = marks["read seen"]
    burst = mark["burst"]
    expect(burst.note == "accepted" and burst.args[5] == OKAY and burst.cycle not in cut
           and burst.end == mark["held"], f"read seen: burst {burst.note}")

    # Burst in the cycle after the last response
    mark = marks["back to back"]
    expect(mark["second"].note == "accepted" and mark["second"].done == mark["first"].end + 1,
           f"back to back: second burst {mark['second'].note} in cycle {mark['second'].done}")
    expect(outcome(mark["dropped"]) == "dropped load" and outcome(mark["opened"]) == "output",
           f"back to back: frames {outcome(mark['dropped'])}, {outcome(mark['opened'])}")
    status = mark["status"].args[1]
    expect(status & LOAD_READY and not status & LOAD_GATE,
           f"back to back: STATUS {status:x} in the cycle after the response")
    expect(mark["stray"].note == "load mode", f"back to back: stray read {mark['stray'].note}")

    # Cut bursts are taken again after the reset and refused
    for name in ("read cut", "last beat cut", "second last beat cut", "response cut"):
        mark = marks[name]
        burst = mark["burst"]
        reset, _ = plan.resets[name]
        expect(cut.get(burst.cycle) == reset and burst.done == mark["retry"]
               and burst.note == "load mode" and burst.args[5] == SLVERR,
               f"{name}: burst taken again in {burst.done} as {burst.note}")
    expect(marks["response cut"]["status"].args[1] & LOAD_GATE,
           "response cut: gate not set before the response")
    burst = marks["response in load mode"]["burst"]
    expect(burst.args[5] == OKAY and burst.cycle not in cut,
           "response in load mode: burst cut by the reset after its response")

    # Reloaded tables
    mark = marks["reload"]
    outcomes = Counter(outcome(command) for command in mark["frames"])
    expect(outcomes["output"] >= len(mark["frames"]) // 2, f"reload: {dict(outcomes)}")
    test.note(f"{len(plan.resets)} resets, {len(cut)} bursts cut, {moved} records on new "
              f"offsets, {mark['bursts']} reload bursts")
