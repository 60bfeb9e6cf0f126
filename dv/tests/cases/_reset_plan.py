"""Reset case helpers."""

import thy_model
from thy_model import AUTO, OKAY, PKG, REG

COUNTERS = thy_model.COUNTER_NAMES
ENABLE = 1 << PKG["CTRL_ENABLE"]
APPLY = 1 << PKG["CTRL_APPLY"]
LOAD_REQ = 1 << PKG["CTRL_LOAD_REQ"]
SNAPSHOT = 1 << PKG["CTRL_SNAPSHOT"]
LOAD_READY = 1 << PKG["STATUS_LOAD_READY"]
LOAD_GATE = 1 << PKG["STATUS_LOAD_GATE"]
LIBRARY = PKG["REGION_LIB"]
CORR = PKG["REGION_CORR"]
OFFSET = PKG["REGION_OFFSET"]
CHANNEL = PKG["REGION_CHAN"]
BURST_WORDS = 256
OFFSET_SHIFT = 611

window = thy_model.axi_window


class Plan:
    """Next free cycle of each port and the marks a case checks."""

    def __init__(self, test, kcode, frame_count):
        self.test = test
        self.params = test.params
        peak = test.photopeak()
        self.kcode = kcode
        self.e_low = peak // 3
        self.e_high = peak * 2
        test.configure(kcode=kcode, e_low=self.e_low, e_high=self.e_high)
        side = test.geometry.side
        box = (0.2 * side, 0.8 * side, 0.2 * side, 0.8 * side)
        self.frames = test.light_frames(frame_count, p_compton=0.0, xy_box=box)
        self.axi_free = 0
        self.beat_free = 0
        self.resets = {}
        self.marks = {}
        self.reloads = 0

    # Event input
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

    def take_frames(self, count):
        taken, self.frames = self.frames[:count], self.frames[count:]
        if len(taken) < count:
            raise RuntimeError("the case ran out of frames")
        return taken

    def traffic(self, cycle, count, spacing):
        """Send ``count`` frames ``spacing`` apart and return their first beats."""
        firsts = []
        for frame in self.take_frames(count):
            firsts.append(self.offer(cycle, frame.beats()))
            cycle = firsts[-1].cycle + spacing
        return firsts

    # Registers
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

    def reenable(self, cycle, kcode=None):
        """Write the configuration and apply it, return the APPLY access cycle."""
        if kcode is not None:
            self.kcode = kcode
        access = self.write(cycle, "CFG_K", self.kcode)
        access = self.write(access, "CFG_E_LOW", self.e_low)
        access = self.write(access, "CFG_E_HIGH", self.e_high)
        return self.control(access, ENABLE | APPLY)

    def snapshot(self, cycle):
        access = self.control(cycle, ENABLE | SNAPSHOT)
        for name in COUNTERS:
            access = self.apb(access, "APBR", REG[name], AUTO)
        return access

    def load_mode(self, cycle, enable=ENABLE):
        """Set LOAD_REQ and return the cycle after LOAD_READY was read as 1."""
        request = self.control(max(cycle, self.axi_free, self.beat_free), enable | LOAD_REQ)
        return self.test.poll(request + 1, "STATUS", LOAD_READY, LOAD_READY) + 1

    # Load port
    def burst_write(self, cycle, address, words, **options):
        cycle = max(cycle, self.axi_free)
        command = self.test.axi_write(cycle, address, words, **options)
        self.axi_free = self.burst_end(cycle, len(words) - 1, options) + 1
        return command

    def burst_read(self, cycle, address, length, **options):
        cycle = max(cycle, self.axi_free)
        command = self.test.axi_read(cycle, address, length, **options)
        self.axi_free = self.burst_end(cycle, length, options) + 1
        return command

    @staticmethod
    def burst_end(take, length, options):
        """Return the last cycle a burst taken in ``take`` may end in."""
        if options.get("hold_response") is not None:
            return options["hold_response"]
        end = take + window(length)
        if options.get("hold_beat") is not None:
            beat, start = options["hold_beat"]
            end = max(end, start + window(length - beat))
        return end

    def variant_words(self, variant):
        """Return (address, data) of every table word, variant 1 with shifted offsets and patterns."""
        words = []
        for address, data, _ in self.test.tables.load_lines():
            if variant and OFFSET <= address < CHANNEL:
                data = (data + OFFSET_SHIFT) & 0xFFFF
            elif variant and address < CORR:
                data = bump_bytes(data)
            words.append((address, data))
        return words

    def variant_tables(self, variant):
        """Return the model tables that a reload of ``variant`` leaves."""
        tables = self.test.tables.copy()
        if variant:
            for address, data in self.variant_words(variant):
                tables.write_word(address, data)
        return tables

    def reload(self, cycle, variant):
        """Write every table word of ``variant`` from load mode.

        Return the cycle after the last burst may have ended, with LOAD_REQ still set.
        """
        take = self.load_mode(cycle)
        bursts = []
        for address, data in self.variant_words(variant):
            start_new = not bursts or len(bursts[-1][1]) == BURST_WORDS or address % 0x1000 == 0 \
                or address != bursts[-1][0] + 8 * len(bursts[-1][1])
            if start_new:
                bursts.append((address, []))
            bursts[-1][1].append(data)
        for address, words in bursts:
            self.burst_write(take, address, words, response=OKAY)
        self.reloads += 1
        return self.axi_free

    # Reset
    def reset(self, name, cycle, length):
        """Reset from ``cycle`` and return the first cycle after it."""
        if cycle <= self.test.apb_done:
            raise AssertionError(f"{name}: reset in cycle {cycle} meets an APB transfer")
        self.test.reset(cycle, length)
        self.resets[name] = (cycle, length)
        self.beat_free = max(self.beat_free, cycle + length)
        return cycle + length


def bump_bytes(word):
    """Return a library word with every byte below 255 raised by one."""
    bumped = 0
    for lane in range(8):
        byte = (word >> (8 * lane)) & 0xFF
        bumped |= min(byte + 1, 255) << (8 * lane)
    return bumped


def outcome_of(run):
    """Return a function giving the outcome of the frame whose first beat is a command."""
    by_first = {frame.first: frame for frame in run.frames}

    def outcome(command):
        frame = by_first.get(command.done)
        return frame.outcome if frame else "no frame"

    return outcome, by_first
