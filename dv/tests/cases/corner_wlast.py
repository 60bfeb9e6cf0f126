"""Table loads with wlast early, late and never, and events on the loaded tables."""

from collections import Counter

import numpy as np

import thy_model
from thy_model import OKAY, PKG, SLVERR

SEED = 173
STALL_PERCENT = 40
ENABLE = 1 << PKG["CTRL_ENABLE"]
APPLY = 1 << PKG["CTRL_APPLY"]
LOAD_REQ = 1 << PKG["CTRL_LOAD_REQ"]
LOAD_READY = 1 << PKG["STATUS_LOAD_READY"]
CORR = PKG["REGION_CORR"]
OFFSET = PKG["REGION_OFFSET"]
CHANNEL = PKG["REGION_CHAN"]
PAGE = 0x1000
LENGTHS = (256, 1, 64, 2, 200, 17, 256, 5, 128, 3, 96, 33)
LIBRARY_NOISE = 3
PEDESTAL_NOISE = 6
GAIN_NOISE = 300
OFFSET_SPREAD = 2500
SKEW_SPREAD = 300
CORR_MOVED = 0.25
STROBES = [0xFF, 0x0F, 0xF0, 0x3C, 0xFF, 0x81, 0xFF, 0x7E]

window = thy_model.axi_window


def modes_for(length):
    """Return the wlast settings drawn for a burst of ``length + 1`` beats."""
    if length == 0:
        return ["late", "none"]
    return ["late", "none", 0, length // 2, length - 1]


class Port:
    """Next free cycles of the load port and the event input, and the bursts sent."""

    def __init__(self, test):
        self.test = test
        self.rng = test.rng
        self.free = 0
        self.beat = 0
        self.bursts = []
        self.modes = Counter()
        self.mode = "last"

    def wlast(self, cycle, mode):
        if mode != self.mode:
            self.test.axi_wlast(cycle, mode)
            self.mode = mode

    def write(self, cycle, address, words, response, mode="last", strobes=None):
        cycle = max(cycle, self.free)
        self.wlast(cycle, mode)
        command = self.test.axi_write(cycle, address, words, identifier=len(self.bursts) % 16,
                                      response=response, strobes=strobes)
        self.bursts.append((command, response))
        self.modes[mode if isinstance(mode, str) else "early"] += 1
        self.free = cycle + window(len(words) - 1) + 2
        return command

    def read(self, cycle, address, length, response):
        cycle = max(cycle, self.free)
        command = self.test.axi_read(cycle, address, length, identifier=len(self.bursts) % 16,
                                     response=response)
        self.bursts.append((command, response))
        self.free = cycle + window(length) + 2
        return command

    def pair(self, cycle, address, words, mode):
        """Offer AW and AR of the same words in one cycle."""
        cycle = max(cycle, self.free)
        self.wlast(cycle, mode)
        write = self.test.axi_write(cycle, address, words, identifier=1, response=OKAY)
        read = self.test.axi_read(cycle, address, len(words) - 1, identifier=2, response=OKAY)
        self.bursts += [(write, OKAY), (read, OKAY)]
        self.modes[mode if isinstance(mode, str) else "early"] += 1
        self.free = cycle + 2 * window(len(words) - 1) + 2

    def send(self, cycle, frame):
        first = max(cycle, self.beat)
        self.beat = self.test.send(first, frame)
        return first


def new_tables(test):
    """Return tables near the setup tables with every table changed."""
    params = test.params
    rng = test.rng
    old = test.tables
    library = np.clip(old.library.astype(np.int64)
                      + rng.integers(-LIBRARY_NOISE, LIBRARY_NOISE + 1, old.library.shape), 0, 255)
    library[:, old.mask] = 0

    # Move a share of the correction cells by one grid point, and send two past the grid
    correction = old.correction.copy()
    moved = rng.random(correction.shape) < CORR_MOVED
    columns = np.clip((correction & 0x3F) + rng.integers(-1, 2, correction.shape), 0, 63)
    rows = np.clip((correction >> 8 & 0x3F) + rng.integers(-1, 2, correction.shape), 0, 63)
    correction = np.where(moved, columns | rows << 8, correction)
    correction[rng.integers(0, correction.size, 2)] = 0x3F3F

    offsets = rng.integers(-OFFSET_SPREAD, OFFSET_SPREAD + 1, params.lib_depth)
    pedestal = np.clip(old.pedestal + rng.integers(-PEDESTAL_NOISE, PEDESTAL_NOISE + 1,
                                                   params.n_ch), 0, 0xFFF)
    gain = np.clip(old.gain + rng.integers(-GAIN_NOISE, GAIN_NOISE + 1, params.n_ch), 0, 0xFFFF)
    skew = rng.integers(-SKEW_SPREAD, SKEW_SPREAD + 1, params.n_ch)
    return thy_model.Tables(params, library, correction, offsets, pedestal, gain, old.mask, skew)


def split(lines):
    """Cut table words into bursts of the listed lengths that never cross 4 KB."""
    bursts = []
    turn = 0
    for address, data, _ in lines:
        joins = False
        if bursts:
            first, words, size = bursts[-1]
            joins = address == first + 8 * len(words) and address % PAGE and len(words) < size
        if not joins:
            bursts.append((address, [], LENGTHS[turn % len(LENGTHS)]))
            turn += 1
        bursts[-1][1].append(data)
    return [(address, words) for address, words, _ in bursts]


def build(test):
    params = test.params
    port = Port(test)
    test.port = port
    side = test.geometry.side
    box = (0.2 * side, 0.8 * side, 0.2 * side, 0.8 * side)
    frames = test.light_frames(60, p_compton=0.0, xy_box=box)
    test.sink(0, 1)

    # Refuse stray bursts with every wlast setting while events run on the setup tables
    before = []
    cycle = 20
    for number, mode in enumerate(["late", "none", 0, 6, "last"]):
        start = port.send(cycle, frames.pop())
        before.append(start)
        port.write(start + number, CORR + 8 * 64 * number, port.rng.integers(0, 1 << 16, 8),
                   SLVERR, mode=mode)
        cycle = start + params.ii + 20
    cycle = max(cycle, port.free, port.beat)

    # Enter load mode
    request = test.apb_write(cycle, "CTRL", ENABLE | LOAD_REQ)
    cycle = test.poll(request + 1, "STATUS", LOAD_READY, LOAD_READY) + 2

    # Load every table in bursts of mixed length, each with a wlast setting of its own
    tables = new_tables(test)
    bursts = split(tables.load_lines())
    for number, (address, words) in enumerate(bursts):
        modes = modes_for(len(words) - 1)
        mode = modes[number % len(modes)]
        if number % 7 == 3:
            test.axi_stall(max(cycle, port.free), STALL_PERCENT, int(port.rng.integers(1, 1 << 16)))
        strobes = None
        if number % 11 == 5:
            strobes = [STROBES[beat % len(STROBES)] for beat in range(len(words))]
        port.write(cycle, address, words, OKAY, mode=mode, strobes=strobes)
        if number % 7 == 3:
            test.axi_stall(port.free, 0, 0)
    port.wlast(port.free, "last")

    # Refuse malformed bursts with wlast early, late and never, they still take every beat
    cycle = port.free
    for mode, address, length in (("none", CORR + PAGE - 16, 3), ("late", CORR + 4, 1),
                                  (1, 0x7F0000, 15), ("none", CHANNEL + 8 * params.n_ch - 8, 1)):
        port.write(cycle, address, port.rng.integers(0, 1 << 16, length + 1), SLVERR, mode=mode)

    # Offer a write and a read of the same words together, wlast never asserted
    port.pair(cycle, OFFSET + 8 * 40, [int(value) & 0xFFFF for value in
                                       port.rng.integers(-500, 500, 8)], "none")
    port.wlast(port.free, "last")

    # Read back a sample of every table
    for _, base, size in tables.regions():
        length = min(size // 8, 64) - 1
        port.read(cycle, base, length, OKAY)
        port.read(cycle, base + size - 8 * (length + 1), length, OKAY)

    # Leave load mode and run events on the loaded tables
    cycle = max(port.free, port.beat)
    test.apb_write(cycle, "CTRL", ENABLE)
    test.after = []
    cycle += 10
    for _ in range(24):
        frame = frames.pop()
        test.after.append((port.send(cycle, frame), frame))
        cycle = test.after[-1][0] + params.ii + int(port.rng.integers(0, 60))
    test.before = before
    test.end(port.beat + 400)


def check(test, run):
    port = test.port
    by_first = {frame.first: frame for frame in run.frames}

    # Check the responses the case intended
    for command, response in port.bursts:
        if command.args[5] != response:
            raise AssertionError(f"{command.kind} in cycle {command.cycle}: {command.note}")

    # Check that events ran and that the loaded tables changed their records
    for first in test.before:
        if by_first[first].outcome != "output":
            raise AssertionError(f"frame in cycle {first} beside a stray burst: "
                                 f"{by_first[first].outcome}")
    changed = records = 0
    for first, frame in test.after:
        event = by_first[first]
        if event.outcome != "output":
            continue
        records += 1
        old = test.result(frame)
        if old is None or old[0] != event.record:
            changed += 1
    if records < len(test.after) // 2 or changed < records - 1:
        raise AssertionError(f"{records} records on the loaded tables, {changed} changed by them")
    test.note("write bursts by wlast: " + ", ".join(f"{mode} {count}" for mode, count in
                                                    sorted(port.modes.items())))
    test.note(f"{records} records on the loaded tables, {changed} differ from the setup tables")
