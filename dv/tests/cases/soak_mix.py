"""Mixed-traffic soak."""

import heapq
from collections import Counter, deque

import numpy as np

import readout
import thy_model
from thy_model import FIELD_20, PKG, REG, STAMP_MOD

SEED = 301
FRAMES = 6000
RESETS = 0
LONG = True

COUNTERS = thy_model.COUNTER_NAMES
QUEUE = PKG["QUEUE_EVENTS"]
CORR = PKG["REGION_CORR"]
OFFSET = PKG["REGION_OFFSET"]
CHANNEL = PKG["REGION_CHAN"]
ENABLE = 1 << PKG["CTRL_ENABLE"]
APPLY = 1 << PKG["CTRL_APPLY"]
LOAD_REQ = 1 << PKG["CTRL_LOAD_REQ"]
SNAPSHOT = 1 << PKG["CTRL_SNAPSHOT"]
LOAD_READY = 1 << PKG["STATUS_LOAD_READY"]
UNMAPPED = (0x020, 0x03C, 0x06C, 0x100, 0xFFC)
READ_ONLY = ("ID", "STATUS", "ACTIVE", "CNT_ACCEPTED", "CNT_OUTPUT", "SNAP_IN_FLIGHT")

SEGMENTS = ("traffic", "burst", "errors", "config", "load", "probe", "full")
GOOD_KINDS = {"light": 60, "edge": 10, "wrap": 4, "saturated": 2, "hot": 4, "zero": 2, "dim": 3,
              "bright": 3, "no hit": 2, "one hit": 3, "padding": 7, "window edge": 3,
              "wild stamps": 3}
ERROR_KINDS = ("truncated", "first beat only", "cut", "length", "length and stray", "order",
               "wrong channel", "duplicate", "skipped beat", "orphan", "orphan with tlast",
               "far orphan")
OUTCOMES = ("output", "dropped full", "dropped load", "dropped load (abort)", "dropped disabled",
            "energy reject", "truncation (tlast)", "truncation (channel 0)", "length", "order",
            "order (orphan)")


burst_window = thy_model.axi_window


class Soak:
    """Stimulus state of one soak run."""

    def __init__(self, test, resets):
        self.test = test
        self.params = test.params
        self.rng = test.rng
        self.side = test.geometry.side
        self.peak = test.photopeak()
        self.pools = {"light": deque(), "edge": deque(), "wrap": deque()}
        self.beat = 20
        self.sink_from = 0
        self.sink_level = 1
        self.axi_free = 0
        self.enable = 1
        self.load_req = 0
        self.kcode = int(self.rng.integers(0, 5))
        self.e_low = self.peak // 4
        self.e_high = self.peak * 2
        self.resets = resets
        self.probes = []
        self.tally = Counter()
        self.good_frames = 0
        self.ready_reads = []
        self.early_bursts = []
        self.hidden = []
        self.hidden_until = 0
        self.starts = []
        self.gate_clear = -10
        self.sent = Counter()
        self.error_menu = []
        self.segment_menu = []
        test.configure(kcode=self.kcode, e_low=self.e_low, e_high=self.e_high)
        test.sink(0, 1)

    # Random helpers
    def chance(self, probability):
        return self.rng.random() < probability

    def between(self, low, high):
        return int(self.rng.integers(low, high + 1))

    def pick(self, options):
        return options[int(self.rng.integers(len(options)))]

    def weighted(self, weights):
        names = list(weights)
        values = np.array([weights[name] for name in names], dtype=float)
        return names[int(self.rng.choice(len(names), p=values / values.sum()))]

    # Frame sources
    def draw(self, pool):
        frames = self.pools[pool]
        if not frames:
            side = self.side
            if pool == "light":
                frames.extend(self.test.light_frames(256, scatter_fraction=0.2))
            elif pool == "edge":
                strip = 0.07 * side
                boxes = [(0, strip, 0, side), (side - strip, side, 0, side), (0, side, 0, strip),
                         (0, side, side - strip, side), (0, strip, 0, strip),
                         (side - strip, side, side - strip, side), (0, strip, side - strip, side),
                         (side - strip, side, 0, strip)]
                for box in boxes:
                    frames.extend(self.test.light_frames(12, xy_box=box, p_compton=0.1))
                shuffled = list(frames)
                self.rng.shuffle(shuffled)
                frames.clear()
                frames.extend(shuffled)
            else:
                near = (STAMP_MOD - self.rng.integers(0, 60, 64)) % STAMP_MOD
                frames.extend(self.test.light_frames(64, t_true=near))
        return frames.popleft()

    def good(self):
        """Return the beats of one well-formed frame of a random kind."""
        kind = self.weighted(GOOD_KINDS)
        self.sent[kind] += 1
        self.good_frames += 1
        if kind in ("edge", "wrap"):
            return self.draw(kind).beats()
        if kind == "window edge":
            return self.window_edge().beats()
        frame = self.draw("light").copy()
        n_ch = self.params.n_ch
        if kind == "saturated":
            frame.charges[:] = thy_model.CHARGE_MAX
        elif kind == "hot":
            hot = self.rng.choice(n_ch, self.between(1, 6), replace=False)
            frame.charges[hot] = thy_model.CHARGE_MAX
        elif kind == "zero":
            frame.charges[:] = 0
        elif kind == "dim":
            frame.charges = frame.charges // self.between(2, 6)
        elif kind == "bright":
            frame.charges = np.minimum(frame.charges * 3 // 2, thy_model.CHARGE_MAX)
        elif kind == "no hit":
            frame.hits[:] = False
        elif kind == "one hit":
            frame.hits[:] = False
            frame.hits[self.between(0, n_ch - 1)] = True
        elif kind == "wild stamps":
            # Spread the stamps over the whole range, past the span that keeps the keys wrap-safe
            frame.stamps = self.rng.integers(0, STAMP_MOD, n_ch)
        beats = frame.beats()
        if kind == "padding":
            beats = self.padded(beats)
        return beats

    def window_edge(self):
        """Return a frame whose energy sum sits on or next to an edge of the energy window."""
        test = self.test
        target = self.pick([self.e_low - 1, self.e_low, self.e_high, self.e_high + 1])
        target = min(max(target, 1), FIELD_20)
        pedestal = test.tables.pedestal
        for _ in range(4):
            frame = self.draw("light").copy()
            factor = target / max(test.energy(frame), 1)
            signal = np.maximum(frame.charges - pedestal, 0) * factor
            frame.charges = np.minimum(np.rint(pedestal + signal), thy_model.CHARGE_MAX)
            frame.charges = frame.charges.astype(np.int64)
            try:
                return test.tune_energy(frame, target)
            except RuntimeError:
                continue
        return frame

    def padded(self, beats):
        # Fill the lanes past N_CH of the last beat, which the block must ignore
        used = self.params.n_ch - 4 * (len(beats) - 1)
        tdata, tuser, tlast = beats[-1]
        for lane in range(used, 4):
            tdata |= int(self.rng.integers(1, 1 << 32)) << (32 * lane)
            tuser |= self.between(0, 1) << lane
        return beats[:-1] + [(tdata, tuser, tlast)]

    def faulty(self):
        """Return the beats of one faulty frame, a good frame after it where the fault needs one."""
        if not self.error_menu:
            self.error_menu = list(ERROR_KINDS)
            self.rng.shuffle(self.error_menu)
        kind = self.error_menu.pop()
        self.sent[kind] += 1
        count = self.params.beats
        beats = self.good()
        if kind == "truncated":
            return readout.truncated(beats, self.between(2, count - 1))
        if kind == "first beat only":
            return readout.truncated(beats, 1)
        if kind == "cut":
            return readout.cut_by_next(beats, self.between(1, count - 1), self.good())
        if kind == "length":
            return readout.without_tlast(beats)
        if kind == "length and stray":
            tdata, tuser, _ = beats[-1]
            stray = [(tdata, (tuser & 0xF) | ((4 * (count + extra)) & 0xFF) << 4, 0)
                     for extra in range(self.between(1, 3))]
            if self.chance(0.5):
                stray[-1] = (stray[-1][0], stray[-1][1], 1)
            return readout.without_tlast(beats) + stray
        if kind == "order":
            return readout.with_wrong_channel(beats, self.between(1, count - 1))
        if kind == "wrong channel":
            index = self.between(1, count - 1)
            channel = self.pick([value for value in range(1, 256) if value != 4 * index])
            return readout.with_wrong_channel(beats, index, channel)
        if kind == "duplicate":
            index = self.between(1, count - 2)
            return beats[:index + 1] + [beats[index]] + beats[index + 1:]
        if kind == "skipped beat":
            index = self.between(1, count - 2)
            return beats[:index] + beats[index + 1:]
        if kind == "orphan":
            start = self.between(1, count - 1)
            return readout.without_tlast(beats[start:self.between(start + 1, count)])
        if kind == "orphan with tlast":
            start = self.between(1, count - 1)
            return beats[start:]
        tdata, tuser, _ = beats[0]
        return [(tdata, (tuser & 0xF) | (self.between(4 * count, 255) << 4), self.between(0, 1))]

    # Ports
    def offer(self, start, beats, bubbles=0.0):
        """Offer beats from ``start``, with idle cycles between some, return the first cycle."""
        cycle = max(start, self.beat)
        first = cycle
        self.starts.append(first)
        for tdata, tuser, tlast in beats:
            self.test.add(cycle, "BEAT", tdata, tuser, int(tlast))
            cycle += 1
            if bubbles and self.chance(bubbles):
                cycle += self.between(1, 3)
        self.beat = cycle
        return first

    def apb(self, cycle, kind, address, data):
        """Queue an APB command in order after the previous one, return its access cycle."""
        cycle = max(cycle, self.test.apb_done)
        self.test.add(cycle, kind, address, data)
        return self.test._apb_cycle(cycle)

    def write(self, cycle, name, data):
        return self.apb(cycle, "APBW", REG[name], int(data))

    def read(self, cycle, name):
        return self.apb(cycle, "APBR", REG[name], thy_model.AUTO)

    def control(self, cycle, apply=False, snapshot=False):
        value = (ENABLE if self.enable else 0) | (LOAD_REQ if self.load_req else 0)
        value |= (APPLY if apply else 0) | (SNAPSHOT if snapshot else 0)
        return self.write(cycle, "CTRL", value)

    def snapshot(self, cycle, apply=False):
        """Take a snapshot and read every counter back in a random order."""
        access = self.control(cycle, apply=apply, snapshot=True)
        for index in self.rng.permutation(len(COUNTERS)):
            access = self.read(access, COUNTERS[index])
        self.tally["snapshots"] += 1
        return access

    def sink(self, cycle, level):
        cycle = max(cycle, self.sink_from)
        self.test.sink(cycle, level)
        self.sink_from = cycle
        self.sink_level = level
        return cycle

    def sink_runs(self, start, stop, style):
        """Toggle the sink in runs from ``start`` to ``stop`` and leave it ready."""
        lengths = {"flicker": (1, 8), "short": (5, 60), "long": (100, 900)}
        cycle = max(start, self.sink_from)
        level = self.sink_level
        while cycle < stop:
            if style == "mixed":
                low, high = lengths[self.pick(list(lengths))]
            else:
                low, high = lengths[style]
            level ^= 1
            self.sink(cycle, level)
            cycle += self.between(low, high)
        self.sink(cycle, 1)
        return cycle

    # Configuration
    def new_config(self, cycle):
        """Write a random set of shadows, return the last access cycle."""
        access = max(cycle, self.test.apb_done)
        if self.chance(0.7):
            self.kcode = self.between(0, 7)
            data = self.kcode | self.pick([0, 0, 0xFFFFFFF8, 0x80])
            access = self.write(access, "CFG_K", data)
        if self.chance(0.5):
            peak = self.peak
            lows = [0, 1, peak // 4, peak // 4, peak // 3, peak // 2, peak * 8 // 10]
            highs = [FIELD_20, peak * 2, peak * 2, peak * 13 // 10, peak * 11 // 10, peak]
            self.e_low = self.pick(lows)
            self.e_high = self.pick(highs)
            if self.chance(0.05):
                self.e_low, self.e_high = self.e_high, self.e_low
            garbage = self.pick([0, 0, 0xFFF00000])
            access = self.write(access, "CFG_E_LOW", self.e_low | garbage)
            access = self.write(access, "CFG_E_HIGH", self.e_high | garbage)
        return access

    # Segments
    def traffic(self, start, frames, gap, errors, bubbles):
        """Offer ``frames`` frames with exponential gaps, return (first, last) cycles."""
        cycle = max(start, self.beat)
        first = cycle
        for _ in range(frames):
            beats = self.faulty() if self.chance(errors) else self.good()
            self.offer(cycle, beats, bubbles)
            cycle = self.beat + (int(self.rng.exponential(gap)) if gap else 0)
        return first, self.beat

    def overlay(self, start, stop, actions):
        """Run APB actions at random cycles between ``start`` and ``stop``."""
        queue = [(self.between(start, max(start, stop)), number, action)
                 for number, action in enumerate(actions)]
        heapq.heapify(queue)
        number = len(actions)
        while queue:
            cycle, _, action = heapq.heappop(queue)
            if action == "snapshot":
                self.snapshot(cycle, apply=self.chance(0.2))
            elif action == "apply":
                access = self.new_config(cycle)
                self.control(access, apply=True, snapshot=self.chance(0.2))
                self.tally["applies"] += 1
            elif action == "shadow":
                self.new_config(cycle)
            elif action == "disable":
                self.enable = 0
                access = self.control(cycle, apply=True)
                number += 1
                heapq.heappush(queue, (access + self.between(20, 1500), number, "enable"))
                self.tally["disables"] += 1
            elif action == "enable":
                self.enable = 1
                self.control(cycle, apply=True)
            elif action == "status":
                access = cycle
                for name in self.rng.permutation(["STATUS", "ACTIVE", "CTRL", "CFG_K",
                                                  "CFG_E_LOW", "CFG_E_HIGH"])[:self.between(1, 4)]:
                    access = self.read(access, str(name))
            elif action == "stray":
                address = self.pick(UNMAPPED)
                if self.chance(0.4):
                    self.write(cycle, self.pick(READ_ONLY), 0xFFFFFFFF)
                elif self.chance(0.5):
                    self.apb(cycle, "APBW", address, 0xFFFFFFFF)
                else:
                    self.apb(cycle, "APBR", address, thy_model.AUTO)

    def hidden_bursts(self, start, stop):
        """Offer refused bursts outside load mode while frames arrive.

        A burst taken while LOAD_READY is 0 never sets the load gate, so the frames beside it
        must all pass.
        """
        starts = [cycle for cycle in self.starts[-200:] if start <= cycle <= stop]
        for _ in range(self.between(1, 3)):
            # Start the burst a few cycles ahead of a frame
            cycle = self.pick(starts) - self.between(0, 4) if starts else start
            cycle = max(cycle, self.axi_free, self.gate_clear + 4)
            length = self.between(0, 15)
            address = self.pick([0, CORR, OFFSET]) + 8 * self.between(0, 255)
            if self.chance(0.5):
                kind, data = "AXIW", [self.random_word() for _ in range(length + 1)]
            else:
                kind, data = "AXIR", [0] * (length + 1)
            identifier = self.between(0, 15)

            # Keep the burst inside the segment, because a later one may enter load mode
            if cycle > stop:
                continue
            if kind == "AXIW":
                self.test.axi_write(cycle, address, data, identifier=identifier,
                                    response=thy_model.SLVERR)
            else:
                self.test.axi_read(cycle, address, length, identifier=identifier,
                                   response=thy_model.SLVERR)
            self.hidden.append(self.test.commands[-1])
            self.axi_free = cycle + burst_window(length) + 1
            self.hidden_until = self.axi_free
            self.tally["hidden stray bursts"] += 1

    def segment_traffic(self, start):
        frames = self.between(10, 40)
        gap = self.pick([20, 80, 180, 300, 500])
        first, last = self.traffic(start, frames, gap, self.pick([0.0, 0.05, 0.2]),
                                   self.pick([0.0, 0.0, 0.2]))
        self.sink_runs(first, last, self.pick(["flicker", "short", "long", "mixed", "mixed"]))
        actions = list(self.rng.choice(["snapshot", "apply", "shadow", "status", "stray",
                                        "disable"], self.between(1, 6),
                                       p=[0.3, 0.25, 0.1, 0.2, 0.05, 0.1]))
        self.overlay(first, last, actions)
        if self.chance(0.4):
            self.hidden_bursts(first, last)
        return last

    def segment_burst(self, start):
        """Fill the queue at line rate, with the sink held for a while to keep the credits."""
        frames = self.between(20, 40)
        first_time = not self.tally["bursts"]
        stalled = self.chance(0.6) or first_time
        self.tally["bursts"] += 1
        first = max(start, self.beat)
        if stalled:
            self.sink(first - self.between(0, 400), 0)
        first, last = self.traffic(first, frames, 0, self.pick([0.0, 0.1, 0.25]), 0.0)
        if stalled:
            self.sink(last + self.between(100 if first_time else -200, 3000), 1)
        actions = ["snapshot"] * self.between(1, 3) + ["status"] * self.between(0, 2)
        self.overlay(first, last + 400, actions)
        return last

    def segment_errors(self, start):
        """Send runs of faulty frames between good frames, often back to back."""
        cycle = max(start, self.beat)
        first = cycle
        for _ in range(self.between(4, 12)):
            beats = []
            for _ in range(self.between(1, 3)):
                beats += self.faulty()
            beats += self.good()
            self.offer(cycle, beats, self.pick([0.0, 0.1]))
            cycle = self.beat + self.pick([0, 0, 5, 40, 250])
        self.overlay(first, self.beat, ["snapshot", "status"])
        return self.beat

    def segment_config(self, start):
        """Change the configuration between frames arriving at a steady rate."""
        first, last = self.traffic(start, self.between(15, 40), self.pick([30, 120, 250]), 0.05,
                                   0.0)
        actions = ["apply"] * self.between(2, 5) + ["shadow", "snapshot"]
        if self.chance(0.5):
            actions.append("disable")
        self.overlay(first, last, actions)
        if self.chance(0.4):
            self.hidden_bursts(first, last)
        return last

    def segment_load(self, start):
        """Reload tables in load mode while frames keep arriving."""
        test = self.test
        params = self.params
        first, last = self.traffic(start, self.between(10, 25), self.pick([40, 150, 300]), 0.1,
                                   0.1)
        if self.chance(0.3):
            self.sink_runs(first, self.between(first, last), "short")
        self.load_req = 1
        if self.chance(0.3):
            self.enable = 0
        if self.chance(0.5) or not self.tally["aborts"]:
            # Raise the gate a few beats into a frame, which must abort it
            self.tally["aborts"] += 1
            cycle = self.offer(max(self.beat, test.apb_done + 4, self.hidden_until), self.good())
            access = cycle + self.between(0, params.beats - 2)
            request = self.control(access - 1, snapshot=self.chance(0.3))
            if request != access:
                raise AssertionError(f"LOAD_REQ access in cycle {request}, planned for {access}")
        else:
            request = self.control(max(self.between(first, last), self.hidden_until),
                                   snapshot=self.chance(0.3))
        return self.load_session(request)

    def load_session(self, request):
        """Drain, write tables and leave load mode, with frames arriving all along."""
        test = self.test
        params = self.params
        self.tally["loads"] += 1

        # Keep frames coming while the queue drains
        self.traffic(request, self.between(3, 12), self.pick([20, 100, 300]), 0.1, 0.1)
        stall = self.pick([0, 0, 30, 70])
        cycle = max(request + 1, self.axi_free)
        if stall:
            test.axi_stall(cycle, stall, self.between(1, 1 << 16))
        if self.chance(0.4):
            # Offer a burst early, which is refused while events drain
            self.burst_write(cycle, CORR + 8 * self.between(0, 4095), [self.random_word()])
        if self.chance(0.25) or self.tally["loads"] == 1:
            ready = self.poll_ready(request)
        else:
            # Wait out the longest drain instead, because every poll runs the model from cycle 0
            if self.sink_level != 1:
                raise AssertionError("sink left stalled ahead of a load")
            ready = self.read(max(request, self.sink_from) + self.drain_bound(), "STATUS")
            self.ready_reads.append(test.commands[-1])
        self.sink_from = max(self.sink_from, ready)

        # Write entries that the next frames are likely to use
        cycle = max(ready + 1, self.axi_free)
        for _ in range(self.between(2, 6)):
            cycle = self.table_burst(cycle)
        if stall:
            test.axi_stall(cycle, 0, 1)

        # Let the gate fall at the end of the last burst, or clear it in mid-burst
        self.load_req = 0
        self.enable = 1
        if self.chance(0.3) and self.beat <= cycle:
            length = self.between(8, 31)
            base = OFFSET + 8 * self.between(0, params.lib_depth - 32)
            base -= base % 256
            self.burst_write(cycle, base, [self.between(0, 0xFFFF) for _ in range(length + 1)])
            self.control(cycle + 1, apply=self.chance(0.5))
            self.beat = max(self.beat, self.axi_free + 1)
        else:
            self.gate_clear = self.control(max(cycle, self.axi_free), apply=self.chance(0.5))
        _, last = self.traffic(test.apb_done + self.between(1, 40), self.between(10, 30),
                               self.pick([60, 200, 300]), 0.05, 0.0)

        # Refuse a stray burst outside load mode, with no frame starting while it runs
        if self.chance(0.3):
            cycle = max(last + 2, self.axi_free)
            self.burst_write(cycle, CORR, [self.random_word()])
            self.beat = max(self.beat, self.axi_free + 1)
            test.apb_done = max(test.apb_done, self.axi_free)
            last = self.beat
        return last

    def poll_ready(self, request):
        """Poll LOAD_READY and offer a burst in the cycle before it rises, which must be refused."""
        test = self.test
        if self.chance(0.5):
            # Hold the sink across the drain, so that records can wait in the output FIFO
            self.sink(request + self.between(-100, 200), 0)
            self.sink(request + self.between(300, 5000), 1)
        index = len(test.commands)
        poll = test.add(max(request + 1, test.apb_done), "POLL", REG["STATUS"], LOAD_READY,
                        LOAD_READY)
        run = test.predict()
        ready = run.commands[index].done
        if ready is None:
            raise AssertionError(f"LOAD_READY poll from cycle {poll.cycle} never matches")
        poll.predicted = ready
        test.apb_done = ready
        self.tally["polls"] += 1
        rise = run.load_ready_rise(request + 1)
        if rise - 1 >= self.axi_free:
            self.burst_write(rise - 1, CORR + 8 * self.between(0, 4095), [self.random_word()])
            self.early_bursts.append(test.commands[-1])
        return ready

    def drain_bound(self):
        params = self.params
        events = QUEUE + PKG["CREDITS"] + 1
        return events * (params.ii + params.sched_g + params.pass_len) + params.l1 + 100

    def random_word(self):
        return int(self.rng.integers(0, 1 << 63)) | (self.between(0, 1) << 63)

    def burst_write(self, cycle, address, words, strobes=None):
        cycle = max(cycle, self.axi_free)
        self.test.axi_write(cycle, address, words, identifier=self.between(0, 15),
                            strobes=strobes)
        self.axi_free = cycle + burst_window(len(words) - 1) + 1
        self.tally["bursts written"] += 1
        return self.axi_free

    def burst_read(self, cycle, address, length):
        cycle = max(cycle, self.axi_free)
        self.test.axi_read(cycle, address, length, identifier=self.between(0, 15))
        self.axi_free = cycle + burst_window(length) + 1
        return self.axi_free

    def table_burst(self, cycle):
        """Write an entry or a pattern that coming frames are likely to use, and read it back."""
        params = self.params
        upcoming = self.pools["light"][0] if self.pools["light"] else self.draw_peek()
        result = self.test.result(upcoming)
        target = self.pick(["correction", "offset", "channel", "library", "random"])
        self.tally[f"{target} writes"] += 1
        strobes = None
        if target == "correction" and result is not None:
            cell_x, cell_y = result[1].cell
            point = (self.between(0, params.grid + 3), self.between(0, params.grid + 3))
            address = CORR + 8 * (cell_y * 64 + cell_x)
            words = [point[0] | point[1] << 8 | self.pick([0, 0xFFFF_0000_00C0_C000])]
        elif target == "offset" and result is not None:
            address = OFFSET + 8 * result[1].nearest
            words = [self.between(0, 0xFFFF)]
        elif target == "library" and result is not None:
            address = result[1].nearest * params.pat_stride
            count = params.pat_stride // 8
            words = [self.random_word() for _ in range(count)]
            strobes = [self.between(0, 255) for _ in range(count)]
        elif target == "channel":
            channel = self.between(0, params.n_ch - 1)
            address = CHANNEL + 8 * channel
            tables = self.test.tables
            pedestal = max(int(tables.pedestal[channel]) + self.between(-20, 20), 0)
            gain = int(tables.gain[channel] * self.rng.uniform(0.9, 1.1))
            mask = int(self.chance(0.1))
            skew = self.between(-400, 400) & 0xFFFF
            if self.chance(0.2):
                # Take a field to the end of its range
                field = self.pick(["pedestal", "gain", "skew"])
                if field == "pedestal":
                    pedestal = self.pick([0, 0xFFF])
                elif field == "gain":
                    gain = self.pick([0, 0xFFFF, 0x8000])
                else:
                    skew = self.pick([0x7FFF, 0x8000, 0xFFFF])
            words = [pedestal | gain << 16 | mask << 32 | skew << 48]
            if self.chance(0.3):
                strobes = [self.between(1, 255)]
        else:
            # Leave the channel table out, because random gains and masks would reject most events
            region = self.pick([0, CORR, OFFSET])
            address = region + 8 * self.between(0, 600)
            words = [self.random_word() for _ in range(self.between(1, 16))]
        if self.chance(0.2):
            # Offer AW and AR in one cycle, the write must be taken first
            cycle = max(cycle, self.axi_free)
            self.test.axi_write(cycle, address, words, identifier=self.between(0, 15),
                                strobes=strobes)
            self.test.axi_read(cycle, address, len(words) - 1, identifier=self.between(0, 15))
            self.axi_free = cycle + 2 * burst_window(len(words) - 1) + 1
            self.tally["paired bursts"] += 1
            return self.axi_free
        cycle = self.burst_write(cycle, address, words, strobes)
        if self.chance(0.5):
            cycle = self.burst_read(cycle, address, len(words) - 1)
        return cycle

    def draw_peek(self):
        frame = self.draw("light")
        self.pools["light"].appendleft(frame)
        return frame

    def segment_reset(self, start):
        """Reset in mid-traffic, then configure the block again."""
        test = self.test
        params = self.params
        first, last = self.traffic(start, self.between(5, 20), self.pick([30, 150, 300]), 0.05,
                                   0.0)
        if self.chance(0.4):
            self.sink(first + self.between(0, 300), 0)
        cycle = max(self.between(first, last), test.apb_done + 2, self.axi_free + 1)
        cut = self.chance(0.5)
        if cut:
            # Cut a frame a few beats in
            cycle = self.offer(cycle, self.good()) + self.between(1, params.beats - 1)
        return self.reset_at(cycle, cut)

    def reset_at(self, cycle, cut=False):
        """Reset from ``cycle``, then configure the block again."""
        test = self.test
        if cycle <= max(test.apb_done + 1, self.axi_free) or self.load_req:
            raise AssertionError(f"reset in cycle {cycle} meets a transfer or load mode")
        length = self.between(1, 20)
        test.reset(cycle, length)
        self.tally["resets"] += 1
        if self.beat > cycle:
            self.beat += length + 1
        if cut and self.chance(0.5):
            # Offer a burst in the first cycle after the reset, which is refused, and start no
            # frame until its window has passed, because the model cannot tell the gate there
            self.burst_write(cycle + length, CORR + 8 * self.between(0, 4095), [self.random_word()])
            self.early_bursts.append(test.commands[-1])
            self.beat = max(self.beat, self.axi_free + 1)
        self.enable = 0
        self.kcode, self.e_low, self.e_high = 0, 0, FIELD_20
        self.sink(cycle + self.between(0, 200), 1)

        # Configure again, from the first cycle after the reset at the earliest
        after = cycle + length + self.pick([0, 0, 3, 100, 600])
        self.traffic(cycle + length, self.between(2, 6), self.pick([0, 40]), 0.2, 0.0)
        access = self.new_config(after)
        self.enable = 1
        self.control(access, apply=True)
        return max(self.beat, test.apb_done)

    def segment_probe(self, start):
        """Send one frame to an idle block and act in a cycle next to one of its pipeline steps."""
        test = self.test
        params = self.params
        if self.sink_level != 1:
            raise AssertionError("sink left stalled ahead of a probe")
        quiet = max(start, self.beat, test.apb_done, self.sink_from, self.axi_free)
        first = quiet + self.drain_bound()
        frame = self.draw(self.pick(["light", "light", "edge"]))
        if self.chance(0.15):
            frame = frame.copy()
            frame.charges = frame.charges // 8
        self.offer(first, frame.beats())
        if self.chance(0.5):
            self.traffic(first + self.between(params.beats, params.ii), self.between(1, 4),
                         self.pick([0, 50]), 0.1, 0.0)

        # Work out the steps of the frame on an idle engine
        last = first + params.beats - 1
        steps = {"first beat": first, "last beat": last, "verdict": last + 5, "take": last + 7,
                 "launch": last + params.sched_p}
        steps["staging"] = steps["launch"] + 4
        decision = steps["launch"] + params.pass_len - 1 + params.sched_g
        result = test.result(frame)
        final = decision
        if result is not None and result[1].recentered:
            final += result[1].repass + params.sched_g
            steps["repass"] = decision + 1
        steps.update(decision=decision, final=final, write=final + 2, leave=final + 3)
        name = self.pick(sorted(steps))
        cycle = steps[name] + self.between(-2, 2)
        actions = ["snapshot", "status", "sink", "load"] + (["reset"] * 2 if self.resets else [])
        action = self.pick(actions)
        self.tally[f"probe {action}"] += 1
        self.probes.append((action, name, cycle))

        # Act so that the access, the stall or the reset falls in the chosen cycle
        if action == "snapshot":
            access = self.control(cycle - 1, snapshot=True)
            for index in self.rng.permutation(len(COUNTERS)):
                self.read(access, COUNTERS[index])
        elif action == "status":
            access = self.read(cycle - 1, "STATUS")
            self.read(access, "STATUS")
        elif action == "sink":
            self.sink(cycle, 0)
            self.sink(cycle + self.between(1, 30), 1)
            return max(self.beat, test.apb_done, self.sink_from)
        elif action == "load":
            self.load_req = 1
            access = self.control(cycle - 2, snapshot=self.chance(0.3))
            if access != cycle - 1:
                raise AssertionError(f"LOAD_REQ access in cycle {access}, planned for {cycle - 1}")
            self.load_session(access)
            return max(self.beat, test.apb_done, self.axi_free)
        else:
            return self.reset_at(cycle)
        if access != cycle:
            raise AssertionError(f"probe access in cycle {access}, planned for {cycle}")
        return max(self.beat, test.apb_done)

    def segment_full(self, start):
        """Fill the queue behind a stalled sink and offer first beats next to slot releases."""
        test = self.test
        params = self.params
        if self.sink_level != 1:
            raise AssertionError("sink left stalled ahead of a full-queue probe")
        credits = PKG["CREDITS"]
        quiet = max(start, self.beat, test.apb_done, self.sink_from, self.axi_free)
        quiet += self.drain_bound()

        # Open the energy window, so that every frame but the empty one keeps its slot
        self.e_low, self.e_high = 0, FIELD_20
        access = self.write(quiet, "CFG_E_LOW", 0)
        access = self.write(access, "CFG_E_HIGH", FIELD_20)
        self.enable = 1
        self.control(access, apply=True)

        # Take every credit, then hold one slot short of a full queue
        self.sink(quiet + 10, 0)
        for _ in range(credits):
            self.offer(quiet + 20, self.draw("light").beats())
        wait = params.sched_p + credits * (params.ii + params.sched_g + params.pass_len) + 50
        cycle = self.beat + wait
        for _ in range(QUEUE - 1):
            self.offer(cycle, self.draw("light").beats())

        # Release the last slot with an energy reject, next to a first beat
        empty = self.draw("light").copy()
        empty.charges[:] = 0
        self.offer(self.beat, empty.beats())
        shift = self.between(-1, 2)
        verdict = self.beat - 1 + 5
        self.offer(verdict + shift, self.draw("light").beats())
        self.probes.append(("full", "reject release", verdict + shift))
        if shift < 1:
            self.offer(self.beat, self.draw("light").beats())
        if self.chance(0.5):
            self.snapshot(self.beat + self.between(0, 40))
        else:
            self.read(self.beat + self.between(0, 40), "STATUS")

        # Let one record go, whose credit launches the held event two cycles later
        reopen = max(self.beat, test.apb_done) + self.between(20, 200)
        self.sink(reopen, 1)
        shift = self.between(-1, 2)
        self.offer(reopen + 2 + shift, self.draw("light").beats())
        self.probes.append(("full", "launch release", reopen + 2 + shift))
        self.tally["full-queue probes"] += 1
        return self.beat

    def next_segment(self):
        if not self.segment_menu:
            self.segment_menu = list(SEGMENTS) + list(self.rng.choice(
                SEGMENTS, 5, p=[0.4, 0.1, 0.1, 0.1, 0.1, 0.1, 0.1]))
            self.rng.shuffle(self.segment_menu)
        return self.segment_menu.pop()


def build(test):
    soak = Soak(test, RESETS)
    resets = sorted(test.rng.uniform(0.1, 0.9, RESETS) * FRAMES)
    cycle = 20
    while soak.good_frames < FRAMES:
        if resets and soak.good_frames >= resets[0]:
            resets.pop(0)
            kind = "reset"
        else:
            kind = soak.next_segment()
        soak.tally[f"segment {kind}"] += 1
        cycle = getattr(soak, f"segment_{kind}")(cycle) + soak.between(0, 300)

    # Drain with the sink ready
    end = max(soak.beat, test.apb_done, soak.axi_free, soak.sink_from) + 50
    soak.sink(end, 1)
    soak.snapshot(end + 10)
    test.end(test.apb_done + 2000)
    test.soak = soak



def check(test, run):
    soak = test.soak
    outcomes = Counter(frame.outcome for frame in run.frames)
    missing = [outcome for outcome in OUTCOMES if not outcomes[outcome]]
    if soak.resets and not outcomes["lost in reset"]:
        missing.append("lost in reset")
    if missing:
        raise AssertionError(f"the soak did not produce {missing}: {dict(outcomes)}")

    # Check that the stimulus reached the states it aims at
    recentered = sum(1 for frame in run.records if frame.search.recentered)
    full = max(entry[0] for entry in run.timeline)
    if full != QUEUE or not recentered:
        raise AssertionError(f"queue level reached {full}, {recentered} re-centered records")
    for command in soak.ready_reads:
        if not command.args[1] & LOAD_READY:
            raise AssertionError(f"LOAD_READY not set after the drain, read in {command.done}")
    for command in soak.early_bursts:
        if command.note != "load mode":
            raise AssertionError(f"burst in cycle {command.cycle} not refused for load mode")
    bursts = Counter(command.note for command in test.commands
                     if command.kind in ("AXIW", "AXIR") and command.note)
    if not bursts["accepted"] or not bursts["load mode"]:
        raise AssertionError(f"load port bursts {dict(bursts)}")

    for title, counts in (("outcomes", outcomes), ("meetings", meetings(test, run)),
                          ("activity", soak.tally), ("bursts", bursts), ("frames sent", soak.sent)):
        listing = ", ".join(f"{name} {count}" for name, count in sorted(counts.items()))
        test.note(f"{title}: {listing}")


def meetings(test, run):
    """Count the cycles in which the stimulus made two things meet."""
    frames = run.frames
    timeline = run.timeline
    releases = {frame.launch for frame in frames if frame.launch is not None}
    releases |= {frame.last + 5 for frame in frames if frame.outcome == "energy reject"}
    full = [frame for frame in frames if timeline[frame.first][0] == QUEUE]
    found = Counter()
    found["first beats on a full queue"] = len(full)
    found["of them in a release cycle"] = sum(frame.first in releases for frame in full)
    starts = {frame.first: frame for frame in frames}
    for _, step, cycle in test.soak.probes:
        if step.endswith("release") and cycle in starts and cycle in releases \
                and timeline[cycle][0] == QUEUE:
            found[f"probes on the {step} cycle"] += 1
    for before, frame in zip(frames, frames[1:]):
        if before.outcome == "truncation (channel 0)" and timeline[frame.first][0] == QUEUE:
            found["truncations by a first beat on a full queue"] += 1

    # Snapshots in a cycle that moves a counter
    for command in test.commands:
        if command.kind == "APBW" and command.args[0] == REG["CTRL"] \
                and command.args[1] & SNAPSHOT and command.done + 1 < len(timeline):
            if timeline[command.done][5] != timeline[command.done + 1][5]:
                found["snapshots in a counting cycle"] += 1

    # Work cut by resets
    resets = sorted(command.cycle for command in test.commands if command.kind == "RESET")
    for frame in frames:
        if frame.outcome == "lost in reset":
            cut = min(reset for reset in resets if reset >= frame.first)
            stage = "queued" if frame.launch is None else "searching" if frame.write >= cut \
                else "in the output FIFO"
            found[f"lost in reset while {stage}"] += 1
    return found
