"""Load port corners."""

from collections import Counter

import thy_model
from thy_model import INCR, OKAY, PKG, SIZE_8, SLVERR

SEED = 151
CORR = PKG["REGION_CORR"]
OFFSET = PKG["REGION_OFFSET"]
CHANNEL = PKG["REGION_CHAN"]
ENABLE = 1 << PKG["CTRL_ENABLE"]
LOAD_REQ = 1 << PKG["CTRL_LOAD_REQ"]
LOAD_READY = 1 << PKG["STATUS_LOAD_READY"]
LOAD_GATE = 1 << PKG["STATUS_LOAD_GATE"]
TOP = 1 << 24
HOLES = [0x3C0000, 0x440000, 0x580000, 0x608000, 0x700000, 0x800000, 0xC00000, 0xD00000,
         0xE00000, TOP - 8]
PAGE = 0x1000
FIXED = 0
WRAP = 2
STALL_PERCENT = 50
CHANNEL_STROBES = [0x01, 0x02, 0x04, 0x08, 0x10, 0x20, 0x40, 0x80]
LIBRARY_STROBES = [0xFF, 0x0F, 0xF0, 0x00, 0x81, 0x3C, 0x55, 0xAA]


window = thy_model.axi_window


class LoadPort:
    """Next free cycles of the load port and of the event input, and what was sent."""

    def __init__(self, test):
        self.test = test
        self.params = test.params
        self.rng = test.rng
        self.free = 0
        self.beat = 0
        self.identifier = 0
        self.bursts = []
        self.starts = []
        self.phases = {}

    # Bursts
    def next_id(self):
        self.identifier = (self.identifier + 1) % 16
        return self.identifier

    def words(self, count):
        return [int(self.rng.integers(0, 1 << 63)) | int(self.rng.integers(0, 2)) << 63
                for _ in range(count)]

    def entry(self, base, entries, count):
        """Return the address of ``count`` entries from a random one, inside one 4 KB page."""
        while True:
            address = base + 8 * int(self.rng.integers(0, entries - count + 1))
            if address % PAGE + 8 * count <= PAGE:
                return address

    def add_write(self, cycle, address, words, response, strobes=None, burst=INCR, size=SIZE_8):
        command = self.test.axi_write(cycle, address, words, identifier=self.next_id(),
                                      burst=burst, size=size, response=response, strobes=strobes)
        self.bursts.append((command, response))
        return command

    def add_read(self, cycle, address, length, response, burst=INCR, size=SIZE_8):
        command = self.test.axi_read(cycle, address, length, identifier=self.next_id(),
                                     burst=burst, size=size, response=response)
        self.bursts.append((command, response))
        return command

    def write(self, cycle, address, words, response, **options):
        cycle = max(cycle, self.free)
        self.free = cycle + window(len(words) - 1) + 2
        return self.add_write(cycle, address, words, response, **options)

    def read(self, cycle, address, length, response, **options):
        cycle = max(cycle, self.free)
        self.free = cycle + window(length) + 2
        return self.add_read(cycle, address, length, response, **options)

    def pair(self, cycle, write, read):
        """Offer AW and AR in one cycle, ``write`` as (address, words, strobes, response)."""
        cycle = max(cycle, self.free)
        address, words, strobes, response = write
        first = self.add_write(cycle, address, words, response, strobes=strobes)
        second = self.add_read(cycle, *read)
        self.free = cycle + window(len(words) - 1) + window(read[1]) + 2
        return first, second

    def stall(self, cycle, percent):
        cycle = max(cycle, self.free)
        self.test.axi_stall(cycle, percent, int(self.rng.integers(1, 1 << 16)))
        return cycle

    # Frames
    def send(self, cycle, frame):
        """Offer a frame from ``cycle`` and return the cycle of its first beat."""
        first = max(cycle, self.beat)
        self.beat = self.test.send(first, frame)
        return first


def build(test):
    params = test.params
    port = LoadPort(test)
    side = test.geometry.side
    box = (0.2 * side, 0.8 * side, 0.2 * side, 0.8 * side)
    frames = test.light_frames(120, p_compton=0.0, xy_box=box)
    tables = test.tables
    regions = {name: (base, size) for name, base, size in tables.regions()}
    test.sink(0, 1)
    test.port = port

    # Refuse stray bursts outside load mode while frames arrive
    starts = port.starts
    cycle = 20
    for _ in range(24):
        starts.append(port.send(cycle, frames.pop()))
        cycle = starts[-1] + params.ii + int(port.rng.integers(0, 40))
    port.write(starts[1], CORR + 8 * 100, port.words(16), SLVERR)
    port.read(starts[3] + params.beats // 2, 0, 63, SLVERR)
    port.pair(starts[6] + params.beats - 1, (OFFSET, port.words(8), None, SLVERR),
              (OFFSET, 7, SLVERR))
    port.stall(starts[9], STALL_PERCENT)
    port.write(starts[9], OFFSET + 8 * 32, port.words(32), SLVERR, strobes=[0x0F] * 32)
    port.read(starts[11] + 1, CHANNEL, params.n_ch - 1, SLVERR)
    port.stall(starts[12], 0)
    port.write(starts[13], 0x7F0000, port.words(256), SLVERR)
    test.status_reads = []
    for cycle in (starts[13] + 40, starts[14] + 7):
        test.apb_read(cycle, "STATUS")
        test.status_reads.append((test.commands[-1], 0))
    port.read(starts[20], CORR, 255, SLVERR)
    port.phases["stray"] = (0, len(starts))

    # Ask for load mode with frames arriving and write in the cycle LOAD_READY rises
    cycle = max(port.beat, port.free - 200) + 30
    request = test.apb_write(cycle, "CTRL", ENABLE | LOAD_REQ)
    first = len(starts)
    for gap in (-40, 20, 60, 300, 600):
        starts.append(port.send(request + gap, frames.pop()))
    test.poll(request + 1, "STATUS", LOAD_READY, LOAD_READY)
    rise = test.predict().load_ready_rise(request + 1)
    if rise <= port.free:
        raise RuntimeError(f"LOAD_READY rises in cycle {rise}, the port is busy until {port.free}")
    last = regions["library"][1] - 8
    test.rise_burst = port.write(rise, last, port.words(1), OKAY)
    port.phases["drain"] = (first, len(starts))

    # Write and refuse at the edges of every table
    cycle = port.free
    written = []
    for name, (base, size) in regions.items():
        end = base + size
        count = min(4, size // 8)
        tail = end - 8 * count
        if (tail % PAGE) + 8 * count > PAGE:
            raise RuntimeError(f"the tail of the {name} table crosses 4 KB")
        port.write(cycle, tail, port.words(count), OKAY)
        port.write(cycle, base, port.words(2), OKAY, strobes=[0xFF, 0x5A])
        written += [(tail, count - 1), (base, 1)]
        port.write(cycle, end - 16, port.words(3), SLVERR)
        port.read(cycle, end - 16, 2, SLVERR)
        port.write(cycle, end, port.words(1), SLVERR)
        port.read(cycle, end, 3, SLVERR)
        if base:
            port.write(cycle, base - 8, port.words(2), SLVERR)
            port.read(cycle, base - 8, 0, SLVERR)
        port.read(cycle, tail - 8, count, OKAY)
        port.read(cycle, base, 1, OKAY)

    # Refuse the holes, the images of the tables above bit 22 and the top of the address space
    for address in HOLES:
        if tables.region(address) is not None:
            raise RuntimeError(f"address {address:06x} is not a hole in this build")
        port.write(cycle, address, port.words(1), SLVERR)
        port.read(cycle, address, 0, SLVERR)
    port.write(cycle, TOP - 8, port.words(2), SLVERR)

    # Refuse every malformed read, and the longest refused write
    for burst, size, shift in ((FIXED, SIZE_8, 0), (WRAP, SIZE_8, 0), (3, SIZE_8, 0),
                               (INCR, 2, 0), (INCR, 4, 0), (INCR, SIZE_8, 4),
                               (INCR, SIZE_8, 1)):
        port.read(cycle, CORR + 0x40 + shift, 3, SLVERR, burst=burst, size=size)
    port.read(cycle, CORR + PAGE - 16, 2, SLVERR)
    port.write(cycle, 0x7F0000, port.words(256), SLVERR)
    port.read(cycle, 0x7F0000, 255, SLVERR)

    # Fill a 4 KB page's upper half, ending exactly on the boundary
    port.stall(cycle, STALL_PERCENT)
    half = CORR + PAGE // 2
    port.write(cycle, half, [int(value) for value in port.rng.integers(0, 1 << 16, 256)], OKAY)
    port.read(cycle, half, 255, OKAY)
    written.append((half, 255))

    # Merge byte strobes into library words across a pattern boundary
    stride = params.pat_stride
    while True:
        pattern = int(port.rng.integers(1, params.lib_depth - 2))
        start = pattern * stride + stride - 32
        if start % PAGE + 64 <= PAGE:
            break
    strobes = [LIBRARY_STROBES[beat % 8] for beat in range(8)]
    port.write(cycle, start, port.words(8), OKAY, strobes=strobes)
    silent = (pattern + 2) * stride
    port.write(cycle, silent, port.words(stride // 8), OKAY, strobes=[0] * (stride // 8))
    port.read(cycle, start, 7, OKAY)
    port.read(cycle, silent, stride // 8 - 1, OKAY)
    written += [(start, 7), (silent, stride // 8 - 1)]
    port.stall(cycle, 0)

    # Merge byte strobes into correction, offset and channel entries
    cells = port.entry(CORR, thy_model.CELLS ** 2, 4)
    port.write(cycle, cells, port.words(4), OKAY, strobes=[0x01, 0x02, 0xFC, 0x03])
    offsets = port.entry(OFFSET, params.lib_depth, 4)
    port.write(cycle, offsets, port.words(4), OKAY, strobes=[0x01, 0x02, 0xFC, 0x00])
    channel = int(port.rng.integers(0, params.n_ch - 8))
    original = [tables.read_word(CHANNEL + 8 * (channel + lane)) for lane in range(8)]
    port.write(cycle, CHANNEL + 8 * channel, port.words(8), OKAY, strobes=CHANNEL_STROBES)
    for address, length in ((cells, 3), (offsets, 3), (CHANNEL + 8 * channel, 7)):
        port.read(cycle, address, length, OKAY)

    # Restore the channels but keep the new skews
    port.write(cycle, CHANNEL + 8 * channel, original, OKAY, strobes=[0x3F] * 8)
    port.read(cycle, CHANNEL, params.n_ch - 1, OKAY)
    written += [(cells, 3), (offsets, 3)]

    # Offer AW and AR together, the read sees the write or is refused alone
    shared = OFFSET + 256 * int(port.rng.integers(0, params.lib_depth // 32))
    port.stall(cycle, STALL_PERCENT)
    port.pair(cycle, (shared, port.words(32), [0x03, 0x01, 0x02, 0xFF] * 8, OKAY),
              (shared, 31, OKAY))
    port.pair(cycle, (0x7F0000, port.words(4), None, SLVERR), (cells, 3, OKAY))
    port.pair(cycle, (cells, port.words(2), [0x01, 0x02], OKAY), (cells, 1, SLVERR, INCR, 2))
    port.stall(cycle, 0)
    written.append((shared, 31))

    # Read every written range back
    for address, length in written:
        port.read(cycle, address, length, OKAY)

    # Clear LOAD_REQ in mid-burst with frames arriving
    base = OFFSET + 2048 * int(port.rng.integers(0, params.lib_depth // 256))
    values = [int(value) & 0xFFFF for value in port.rng.integers(-3000, 3001, 256)]
    test.long_burst = port.write(cycle, base, values, OKAY)
    taken = test.long_burst.cycle
    clear = test.apb_write(taken + 1, "CTRL", ENABLE)
    test.apb_read(clear + 8, "STATUS")
    test.status_reads.append((test.commands[-1], LOAD_GATE))
    test.apb_read(clear + 9, "CTRL")
    held = taken + 255 + thy_model.AXI_MIN_EXTRA
    first = len(starts)
    for offset in (1, 5 + params.beats, held - clear - params.beats - 1, held - clear):
        starts.append(port.send(clear + offset, frames.pop()))
    if starts[-1] > held:
        raise RuntimeError(f"first beat in cycle {starts[-1]} after the known gate")
    port.phases["held"] = (first, len(starts))
    first = len(starts)
    reopen = taken + window(255) + 1
    for gap in (0, 1, params.ii):
        starts.append(port.send(reopen + gap, frames.pop()))
    port.phases["reopened"] = (first, len(starts))
    port.read(port.beat, base, 255, SLVERR)

    # Clear LOAD_REQ while a burst refused in load mode runs, which holds the gate to its end
    request = test.apb_write(port.free, "CTRL", ENABLE | LOAD_REQ)
    ready = test.poll(request + 1, "STATUS", LOAD_READY, LOAD_READY)
    refused = port.write(ready + 2, CORR + PAGE - 8, port.words(64), SLVERR)
    clear = test.apb_write(refused.cycle + 4, "CTRL", ENABLE)
    held_gate(test, port, refused, clear, frames, "refused clear")

    # Set and clear LOAD_REQ while a stray burst runs, the gate follows LOAD_REQ alone
    stray = port.read(port.beat + 10, OFFSET, 127, SLVERR)
    request = test.apb_write(stray.cycle + 2, "CTRL", ENABLE | LOAD_REQ)
    clear = test.apb_write(request + 30, "CTRL", ENABLE)
    test.apb_read(clear + 3, "STATUS")
    test.status_reads.append((test.commands[-1], 0))
    first = len(starts)
    for gap in (1, 3 + params.beats):
        starts.append(port.send(clear + gap, frames.pop()))
    port.phases["stray clear"] = (first, len(starts))

    # Send frames over the new tables with stray bursts beside them
    cycle = max(port.beat, port.free) + 20
    port.stall(cycle, STALL_PERCENT)
    first = len(starts)
    for number in range(8):
        starts.append(port.send(cycle, frames.pop()))
        if number % 3 == 0:
            port.pair(starts[-1], (cells, port.words(2), [0xFF, 0x0F], SLVERR), (cells, 1, SLVERR))
        cycle = starts[-1] + params.ii
    port.stall(cycle, 0)
    port.phases["after"] = (first, len(starts))
    test.end(max(port.beat, port.free) + 300)


def held_gate(test, port, burst, clear, frames, phase):
    """Send frames while ``burst`` holds the gate after the LOAD_REQ clear at ``clear``, and after."""
    params = test.params
    length = burst.args[2]
    held = burst.cycle + length + thy_model.AXI_MIN_EXTRA
    test.apb_read(clear + 3, "STATUS")
    test.status_reads.append((test.commands[-1], LOAD_GATE))
    first = len(port.starts)
    for gap in (1, 3 + params.beats):
        port.starts.append(port.send(clear + gap, frames.pop()))
    if port.starts[-1] > held:
        raise RuntimeError(f"first beat in cycle {port.starts[-1]} after the known gate")
    port.phases[phase + " held"] = (first, len(port.starts))
    first = len(port.starts)
    for gap in (0, 50):
        port.starts.append(port.send(burst.cycle + window(length) + 1 + gap, frames.pop()))
    port.phases[phase] = (first, len(port.starts))


def check(test, run):
    port = test.port
    frames = run.frames
    outcomes = [frame.outcome for frame in frames]
    if len(frames) != sum(stop - start for start, stop in port.phases.values()):
        raise AssertionError(f"{len(frames)} frames seen, the case sent a different number")

    # Check the responses the case intended
    for command, response in port.bursts:
        if (command.note == "accepted") != (response == OKAY):
            raise AssertionError(f"{command.kind} in cycle {command.cycle}: {command.note}")
    if test.rise_burst.note != "accepted":
        raise AssertionError("the burst in the LOAD_READY rise cycle was refused")
    for command, gate in test.status_reads:
        if command.args[1] & LOAD_GATE != gate:
            raise AssertionError(f"STATUS read in cycle {command.done} shows {command.args[1]:x}")

    # Check the frame outcomes of every phase
    expected = {"stray": "output", "held": "dropped load", "reopened": "output",
                "refused clear held": "dropped load", "refused clear": "output",
                "stray clear": "output", "after": "output"}
    for phase, outcome in expected.items():
        start, stop = port.phases[phase]
        if outcomes[start:stop] != [outcome] * (stop - start):
            raise AssertionError(f"{phase} frames: {outcomes[start:stop]}")
    start, stop = port.phases["drain"]
    if "output" not in outcomes[start:stop] or "dropped load" not in outcomes[start:stop]:
        raise AssertionError(f"drain frames: {outcomes[start:stop]}")

    # Report what the bursts reached
    notes = Counter(command.note for command, _ in port.bursts)
    stalls = sum(1 for command in test.commands if command.kind == "AXISTALL")
    test.note("bursts: " + ", ".join(f"{note} {count}" for note, count in sorted(notes.items())))
    test.note(f"{stalls} stall settings, LOAD_READY rose in cycle {test.rise_burst.cycle}, "
              f"long burst from cycle {test.long_burst.cycle}")
