"""Thyone-PET reference model."""

import heapq
import itertools
import os
import re
from collections import deque
from dataclasses import dataclass, field

import numpy as np

PKG_PATH = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "rtl", "thy_pkg.sv")

STAMP_MOD = 1 << 20
STAMP_HALF = 1 << 19
CHARGE_MAX = 4095
CELLS = 64
KEEP = 16
KLOG_MAX = 4
RECIP_MAX = (1 << 17) - 1
THIRD = 5592406
PITCH_Q = 26214
CHANNEL_FIELDS = 0xFFFF_0001_FFFF_0FFF
CORR_FIELDS = 0x3F3F
OFFSET_FIELDS = 0xFFFF
FIELD_20 = 0xFFFFF
OKAY = 0
SLVERR = 2
INCR = 1
SIZE_8 = 3
NORM_LANES = 16
AUTO = "auto"
SKIP = "-"


def clog2(value):
    return max(0, (int(value) - 1).bit_length())


def width_of(count):
    return 1 if count <= 1 else clog2(count)


def ceil_div(num, den):
    return -(-num // den)


def sign16(value):
    value = int(value) & 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def read_package(path=PKG_PATH):
    """Return the named constants of thy_pkg as integers."""
    with open(path) as handle:
        source = handle.read()
    values = {}
    pattern = r"localparam\s+(?:int\s+unsigned|logic\s*\[[^\]]*\])\s+(\w+)\s*=\s*([^;]+);"
    for name, text in re.findall(pattern, source):
        text = text.strip()
        sized = re.fullmatch(r"\d+'h([0-9a-fA-F_]+)", text)
        if sized:
            values[name] = int(sized.group(1).replace("_", ""), 16)
        elif re.fullmatch(r"\d+", text):
            values[name] = int(text)

    # Fail on anything this model relies on
    needed = ["ID_VALUE", "QUEUE_EVENTS", "CREDITS", "K_MAX", "REGION_LIB", "REGION_CORR",
              "REGION_OFFSET", "REGION_CHAN", "REC_POS_X_LSB", "REC_POS_Y_LSB", "REC_TIME_LSB",
              "REC_TIME_VALID", "REC_RECENTERED", "REC_DOI_LSB", "REC_SATCNT_LSB",
              "REC_ENERGY_LSB", "REC_NEAREST_LSB", "REC_QUALITY_LSB", "CTRL_ENABLE", "CTRL_APPLY",
              "CTRL_LOAD_REQ", "CTRL_SNAPSHOT", "STATUS_LOAD_READY", "STATUS_IDLE",
              "STATUS_ENABLED", "STATUS_LOAD_GATE", "STATUS_LEVEL_LSB", "STATUS_CREDITS_LSB"]
    needed += ["REG_" + name for name in REGISTER_NAMES]
    missing = [name for name in needed if name not in values]
    if missing:
        raise RuntimeError(f"{path}: constants not found: {' '.join(missing)}")
    return values


REGISTER_NAMES = ["ID", "PARAM", "CTRL", "STATUS", "CFG_K", "CFG_E_LOW", "CFG_E_HIGH", "ACTIVE",
                  "CNT_ACCEPTED", "CNT_OUTPUT", "CNT_DROP_FULL", "CNT_DROP_LOAD",
                  "CNT_DROP_DISABLED", "CNT_ENERGY_REJECT", "CNT_ERR_LENGTH", "CNT_ERR_TRUNC",
                  "CNT_ERR_ORDER", "CNT_RECENTERED", "SNAP_IN_FLIGHT"]
COUNTER_NAMES = REGISTER_NAMES[8:]
PKG = read_package()
REG = {name: PKG["REG_" + name] for name in REGISTER_NAMES}
REG_NAME = {address: name for name, address in REG.items()}


class Params:
    """One build parameter set with its derived sizes."""

    def __init__(self, ch_side=8, grid=32, win=7, doi_bins=4):
        if not 6 <= ch_side <= 12 or not 16 <= grid <= 48 or win not in (5, 7, 9) \
                or not 1 <= doi_bins <= 4:
            raise ValueError(f"parameters out of range: {ch_side},{grid},{win},{doi_bins}")
        self.ch_side = ch_side
        self.grid = grid
        self.win = win
        self.doi_bins = doi_bins

        # Sizes
        self.n_ch = ch_side * ch_side
        self.beats = ceil_div(self.n_ch, 4)
        self.esum_w = 12 + width_of(self.n_ch)
        self.pat_w = 8 * self.n_ch
        self.lib_banks = ceil_div(self.pat_w, 256)
        self.lib_depth = grid * grid * doi_bins
        self.idx_w = width_of(self.lib_depth)
        self.pass_len = win * win * doi_bins
        self.dist_w = 17 + clog2(self.n_ch)
        self.tree = ceil_div(clog2(self.n_ch), 2)
        self.half = win // 2
        self.ku = (2 * 65536 + ch_side) // (2 * ch_side)
        self.pat_stride = 1 << clog2(self.n_ch)

        # Schedule
        self.norm_steps = ceil_div(self.n_ch, NORM_LANES)
        self.sched_p = 17 + self.norm_steps
        self.prep_wait = 10 + self.norm_steps
        self.sched_g = 7 + self.tree
        self.l1 = self.sched_p + self.pass_len - 1 + self.sched_g + 3
        self.ii = self.pass_len + self.sched_g

    @classmethod
    def parse(cls, text):
        values = [int(part) for part in text.split(",")]
        if len(values) != 4:
            raise ValueError("parameters are CH_SIDE,GRID,WIN,DOI_BINS")
        return cls(*values)

    @property
    def key(self):
        return f"c{self.ch_side}_g{self.grid}_w{self.win}_d{self.doi_bins}"

    def text(self):
        return f"{self.ch_side},{self.grid},{self.win},{self.doi_bins}"

    def register_value(self):
        return self.ch_side | (self.grid << 4) | (self.win << 10) | (self.doi_bins << 14)

    def coordinates(self, index):
        """Return (gx, gy, doi) of a pattern index."""
        point, doi = divmod(int(index), self.doi_bins)
        gy, gx = divmod(point, self.grid)
        return gx, gy, doi

    def index(self, gx, gy, doi=0):
        return (gy * self.grid + gx) * self.doi_bins + doi


# Tables

class Tables:
    """Library, correction, time offset and channel tables as the block holds them."""

    def __init__(self, params, library, correction, offsets, pedestal, gain, mask, skew):
        self.params = params
        self.library = np.array(library, dtype=np.uint8).reshape(params.lib_depth, params.n_ch)
        self.correction = np.array(correction, dtype=np.int64) & CORR_FIELDS
        self.offsets = np.array(offsets, dtype=np.int64)
        self.pedestal = np.array(pedestal, dtype=np.int64) & 0xFFF
        self.gain = np.array(gain, dtype=np.int64) & 0xFFFF
        self.mask = np.array(mask, dtype=bool)
        self.skew = np.array(skew, dtype=np.int64)
        self.version = 0
        if self.correction.shape != (CELLS * CELLS,) or self.offsets.shape != (params.lib_depth,):
            raise ValueError("table sizes do not match the parameters")

    def copy(self):
        return Tables(self.params, self.library, self.correction, self.offsets, self.pedestal,
                      self.gain, self.mask, self.skew)

    def equal(self, other):
        return all(np.array_equal(getattr(self, name), getattr(other, name))
                   for name in ("library", "correction", "offsets", "pedestal", "gain", "mask",
                                "skew"))

    # Address map
    def regions(self):
        params = self.params
        return [("library", PKG["REGION_LIB"], params.lib_depth * params.pat_stride),
                ("correction", PKG["REGION_CORR"], 8 * CELLS * CELLS),
                ("offset", PKG["REGION_OFFSET"], 8 * params.lib_depth),
                ("channel", PKG["REGION_CHAN"], 8 * params.n_ch)]

    def region(self, address):
        for name, base, size in self.regions():
            if base <= address < base + size:
                return name, base, size
        return None

    def burst_refused(self, address, length, burst, size):
        """Return the reason a burst is refused on its address or form, or None."""
        if burst != INCR:
            return "burst type"
        if size != SIZE_8:
            return "size"
        if address % 8:
            return "alignment"
        if (address & 0xFFF) + 8 * (length + 1) > 0x1000:
            return "4 KB crossing"
        region = self.region(address)
        if region is None:
            return "unmapped"
        _, base, size_bytes = region
        if address + 8 * length >= base + size_bytes:
            return "past the table"
        return None

    def read_word(self, address):
        name, base, _ = self.region(address)
        offset = address - base
        if name == "library":
            pattern, byte = divmod(offset, self.params.pat_stride)
            word = 0
            for lane in range(8):
                if byte + lane < self.params.n_ch:
                    word |= int(self.library[pattern, byte + lane]) << (8 * lane)
            return word
        entry = offset // 8
        if name == "correction":
            return int(self.correction[entry])
        if name == "offset":
            return int(self.offsets[entry]) & 0xFFFF
        return (int(self.pedestal[entry]) | (int(self.gain[entry]) << 16)
                | (int(self.mask[entry]) << 32) | ((int(self.skew[entry]) & 0xFFFF) << 48))

    def write_word(self, address, data, strobe=0xFF):
        self.version += 1
        name, base, _ = self.region(address)
        offset = address - base
        if name == "library":
            pattern, byte = divmod(offset, self.params.pat_stride)
            for lane in range(8):
                if strobe >> lane & 1 and byte + lane < self.params.n_ch:
                    self.library[pattern, byte + lane] = (data >> (8 * lane)) & 0xFF
            return
        keep = 0
        for lane in range(8):
            if not strobe >> lane & 1:
                keep |= 0xFF << (8 * lane)
        word = (self.read_word(address) & keep) | (data & ~keep & (2 ** 64 - 1))
        entry = offset // 8
        if name == "correction":
            self.correction[entry] = word & CORR_FIELDS
        elif name == "offset":
            self.offsets[entry] = sign16(word)
        else:
            self.pedestal[entry] = word & 0xFFF
            self.gain[entry] = (word >> 16) & 0xFFFF
            self.mask[entry] = bool(word >> 32 & 1)
            self.skew[entry] = sign16(word >> 48)

    def load_lines(self):
        """Return (address, data, strobe) for every word of every table, in address order."""
        lines = []
        for _, base, size in self.regions():
            for address in range(base, base + size, 8):
                lines.append((address, self.read_word(address), 0xFF))
        return lines


# Calibration and energy

def calibrate(tables, charges):
    """Return calibrated charges and saturation flags per channel."""
    charges = np.asarray(charges, dtype=np.int64)
    difference = np.maximum(charges - tables.pedestal, 0)
    value = (difference * tables.gain + (1 << 14)) >> 15
    calibrated = np.where(tables.mask, 0, np.minimum(value, CHARGE_MAX))
    saturated = ~tables.mask & ((charges == CHARGE_MAX) | (value > CHARGE_MAX))
    return calibrated, saturated


def energy_rejected(energy, e_low, e_high):
    return energy == 0 or energy < e_low or energy > e_high


# Reciprocal and normalization

def seed_table():
    """Return SEED[i] = round(2**17 / (1 + (2i+1)/256)), half up."""
    return [((1 << 26) + (257 + 2 * i)) // (2 * (257 + 2 * i)) for i in range(128)]


SEED = seed_table()
SEED_ARRAY = np.array(SEED, dtype=np.int64)


def reciprocal(energy, width):
    """Return (s, Y1) for a nonzero energy sum of ``width`` bits."""
    shift = width - int(energy).bit_length()
    x = (int(energy) << shift) >> (width - 16)
    y0 = SEED[(x >> 8) & 127]
    t = (x * y0) >> 14
    f = (1 << 19) - t
    return shift, min((y0 * f) >> 18, RECIP_MAX)


def reciprocal_array(energy, width):
    """Vector form of ``reciprocal`` for int64 energies below 2**52."""
    energy = np.asarray(energy, dtype=np.int64)
    bits = np.frexp(energy.astype(np.float64))[1].astype(np.int64)
    shift = width - bits
    x = (energy << shift) >> (width - 16)
    y0 = SEED_ARRAY[(x >> 8) & 127]
    t = (x * y0) >> 14
    f = (1 << 19) - t
    return shift, np.minimum((y0 * f) >> 18, RECIP_MAX)


def normalize(params, calibrated, shift, recip):
    """Return the u8 query."""
    scaled = (np.asarray(calibrated, dtype=np.int64) << shift) >> (params.esum_w - 12)
    return np.minimum(255, (scaled * recip + (1 << 18)) >> 19)


def centroid_cells(params, calibrated, shift=None, recip=None):
    """Return (cell_x, cell_y) arrays for calibrated charges of shape (n, N_CH)."""
    calibrated = np.atleast_2d(np.asarray(calibrated, dtype=np.int64))
    side = params.ch_side
    if shift is None:
        energy = calibrated.sum(axis=1)
        shift, recip = reciprocal_array(np.maximum(energy, 1), params.esum_w)
    shift = np.asarray(shift, dtype=np.int64)
    recip = np.asarray(recip, dtype=np.int64)
    grid = calibrated.reshape(len(calibrated), side, side)
    weight = 2 * np.arange(side, dtype=np.int64) + 1
    sums = {"x": grid.sum(axis=1) @ weight, "y": grid.sum(axis=2) @ weight}
    cells = []
    for axis in ("x", "y"):
        scaled = (sums[axis] << shift) >> (params.esum_w - 12)
        unit = (scaled * recip) >> 17
        cells.append(np.minimum(63, (unit * params.ku) >> 22))
    return cells[0], cells[1]


def cell_function(params):
    """Return a batched cell function for library.build_correction."""
    def cells(calibrated):
        calibrated = np.asarray(calibrated, dtype=np.int64)
        cell_x, cell_y = centroid_cells(params, calibrated)
        empty = calibrated.sum(axis=1) == 0
        return np.where(empty, 0, cell_x), np.where(empty, 0, cell_y)
    return cells


# Window and schedule

def grid_point(params, entry):
    gx = int(entry) & 0x3F
    gy = (int(entry) >> 8) & 0x3F
    return min(gx, params.grid - 1), min(gy, params.grid - 1)


def window_origin(params, point):
    return min(max(point - params.half, 0), params.grid - params.win)


def pass_indices(params, origin, skip=None):
    """Return the pattern indices of a pass in visiting order."""
    ox, oy = origin
    indices = []
    for gy in range(oy, oy + params.win):
        for gx in range(ox, ox + params.win):
            if skip is not None and skip[0] <= gx < skip[0] + params.win \
                    and skip[1] <= gy < skip[1] + params.win:
                continue
            base = (gy * params.grid + gx) * params.doi_bins
            indices.extend(range(base, base + params.doi_bins))
    return indices


def repass_length(params, first, second):
    overlap_x = max(0, params.win - abs(second[0] - first[0]))
    overlap_y = max(0, params.win - abs(second[1] - first[1]))
    return (params.win ** 2 - overlap_x * overlap_y) * params.doi_bins


def distances(query, patterns, mask):
    difference = np.asarray(patterns, dtype=np.int64) - np.asarray(query, dtype=np.int64)
    difference[:, np.asarray(mask, dtype=bool)] = 0
    return (difference * difference).sum(axis=1)


# Selector

class Selector:
    """Streaming k-smallest selector over (distance, index) keys."""

    def __init__(self, idx_w):
        self.idx_w = idx_w
        self.keys = []

    def insert(self, distance, index):
        key = (int(distance) << self.idx_w) | int(index)
        if len(self.keys) == KEEP and key >= self.keys[-1]:
            return
        position = len(self.keys)
        while position and self.keys[position - 1] > key:
            position -= 1
        self.keys.insert(position, key)
        del self.keys[KEEP:]

    def insert_pass(self, distances, indices):
        """Insert every pattern of a pass, with the same result as one insert per pattern."""
        keys = (np.asarray(distances, dtype=np.int64) << self.idx_w) \
            | np.asarray(indices, dtype=np.int64)
        merged = np.concatenate([np.array(self.keys, dtype=np.int64), keys])
        self.keys = [int(key) for key in np.sort(merged)[:KEEP]]

    def entries(self):
        mask = (1 << self.idx_w) - 1
        return [(key & mask, key >> self.idx_w) for key in self.keys]


def k_of(kcode):
    return 1 << min(kcode, KLOG_MAX)


# Event arithmetic

@dataclass
class Search:
    query: np.ndarray
    cell: tuple
    point: tuple
    origin: tuple
    first_nearest: int
    rim: bool
    recentered: bool
    second_origin: tuple
    repass: int
    entries: list
    k: int
    pos_x: int
    pos_y: int
    doi: int
    quality: int
    nearest: int


def search(params, tables, calibrated, energy, kcode):
    """Run both passes of one accepted event and form its result."""
    shift, recip = reciprocal(energy, params.esum_w)
    query = normalize(params, calibrated, shift, recip)
    cell_x, cell_y = centroid_cells(params, calibrated[None, :], [shift], [recip])
    cell = (int(cell_x[0]), int(cell_y[0]))
    point = grid_point(params, tables.correction[cell[1] * CELLS + cell[0]])
    origin = (window_origin(params, point[0]), window_origin(params, point[1]))

    # Visit the first window
    selector = Selector(params.idx_w)
    first = pass_indices(params, origin)
    selector.insert_pass(distances(query, tables.library[first], tables.mask), first)
    first_nearest = selector.entries()[0][0]

    # Decide on re-centering
    nx, ny, _ = params.coordinates(first_nearest)
    last = params.win - 1
    rim = nx in (origin[0], origin[0] + last) or ny in (origin[1], origin[1] + last)
    second_origin = (window_origin(params, nx), window_origin(params, ny)) if rim else origin
    recentered = second_origin != origin
    repass = 0
    if recentered:
        second = pass_indices(params, second_origin, skip=origin)
        repass = len(second)
        if repass != repass_length(params, origin, second_origin):
            raise AssertionError("re-centered pass length disagrees with M")
        selector.insert_pass(distances(query, tables.library[second], tables.mask), second)

    # Average the k counted entries
    entries = selector.entries()
    k = k_of(kcode)
    lk = min(kcode, KLOG_MAX)
    sum_x = sum_y = sum_doi = 0
    for index, _ in entries[:k]:
        gx, gy, doi = params.coordinates(index)
        sum_x += gx
        sum_y += gy
        sum_doi += doi
    pos_x = ((2 * sum_x + k) * PITCH_Q + (1 << (lk + 6))) >> (lk + 7)
    pos_y = ((2 * sum_y + k) * PITCH_Q + (1 << (lk + 6))) >> (lk + 7)
    doi = (sum_doi * 16 + (k >> 1)) >> lk
    nearest, quality = entries[0]
    return Search(query, cell, point, origin, first_nearest, rim, recentered, second_origin,
                  repass, entries, k, pos_x, pos_y, doi, quality, nearest)


def event_time(tables, stamps, hits, nearest):
    """Return (time, time_valid) of an event."""
    used = np.flatnonzero(np.asarray(hits, dtype=bool) & ~tables.mask)
    if used.size == 0:
        return 0, 0
    corrected = [(int(stamps[c]) + int(tables.skew[c])) % STAMP_MOD for c in used]
    reference = corrected[0]
    keys = sorted((stamp - reference + STAMP_HALF) % STAMP_MOD for stamp in corrected)
    taken = keys[:min(len(keys), 4)]
    first = (taken[0] + reference - STAMP_HALF) % STAMP_MOD
    spread = sum(key - taken[0] for key in taken[1:])
    if len(taken) == 1:
        time = first
    elif len(taken) == 2:
        time = first + ((spread + 1) >> 1)
    elif len(taken) == 3:
        time = first + (((spread + 1) * THIRD) >> 24)
    else:
        time = first + ((spread + 2) >> 2)
    return (time - int(tables.offsets[nearest])) % STAMP_MOD, 1


def pack_record(pos_x, pos_y, time, time_valid, recentered, doi, sat_count, energy, nearest,
                quality):
    fields = [("REC_POS_X_LSB", pos_x, 16), ("REC_POS_Y_LSB", pos_y, 16),
              ("REC_TIME_LSB", time, 20), ("REC_TIME_VALID", time_valid, 1),
              ("REC_RECENTERED", recentered, 1), ("REC_DOI_LSB", doi, 6),
              ("REC_SATCNT_LSB", sat_count, 8), ("REC_ENERGY_LSB", energy, 20),
              ("REC_NEAREST_LSB", nearest, 14), ("REC_QUALITY_LSB", quality, 25)]
    record = 0
    for name, value, width in fields:
        if not 0 <= int(value) < (1 << width):
            raise AssertionError(f"{name} value {value} does not fit {width} bits")
        record |= int(value) << PKG[name]
    return record


def unpack_record(record):
    widths = {"pos_x": ("REC_POS_X_LSB", 16), "pos_y": ("REC_POS_Y_LSB", 16),
              "time": ("REC_TIME_LSB", 20), "time_valid": ("REC_TIME_VALID", 1),
              "recentered": ("REC_RECENTERED", 1), "doi": ("REC_DOI_LSB", 6),
              "sat_count": ("REC_SATCNT_LSB", 8), "energy": ("REC_ENERGY_LSB", 20),
              "nearest": ("REC_NEAREST_LSB", 14), "quality": ("REC_QUALITY_LSB", 25)}
    return {name: (record >> PKG[lsb]) & ((1 << width) - 1) for name, (lsb, width) in widths.items()}


def frame_channels(params, beats):
    """Return (charges, stamps, hits) of a frame's beats, lanes past N_CH ignored."""
    charges = np.zeros(params.n_ch, dtype=np.int64)
    stamps = np.zeros(params.n_ch, dtype=np.int64)
    hits = np.zeros(params.n_ch, dtype=bool)
    for beat, (tdata, tuser, _) in enumerate(beats):
        for lane in range(4):
            channel = 4 * beat + lane
            if channel < params.n_ch:
                word = (tdata >> (32 * lane)) & 0xFFFFFFFF
                charges[channel] = word & 0xFFF
                stamps[channel] = word >> 12
                hits[channel] = bool(tuser >> lane & 1)
    return charges, stamps, hits


def process(params, tables, charges, stamps, hits, kcode, e_low=0, e_high=FIELD_20):
    """Return the whole untimed result of one frame, or None when energy rejected."""
    calibrated, saturated = calibrate(tables, charges)
    energy = int(calibrated.sum())
    if energy_rejected(energy, e_low, e_high):
        return None
    result = search(params, tables, calibrated, energy, kcode)
    time, time_valid = event_time(tables, stamps, hits, result.nearest)
    record = pack_record(result.pos_x, result.pos_y, time, time_valid, int(result.recentered),
                         result.doi, int(saturated.sum()), energy, result.nearest,
                         result.quality)
    return record, result


# Cycle model

@dataclass
class Command:
    cycle: int
    kind: str
    args: list = field(default_factory=list)
    done: int = None
    note: str = ""


@dataclass
class Event:
    number: int
    first: int
    config: tuple
    beats: list = field(default_factory=list)
    outcome: str = "open"
    last: int = None
    energy: int = 0
    sat_count: int = 0
    calibrated: object = None
    charges: object = None
    stamps: object = None
    hits: object = None
    tables_version: int = None
    head: int = None
    take: int = None
    launch: int = None
    decision: int = None
    final: int = None
    write: int = None
    leave: int = None
    leave_checked: bool = True
    search: object = None
    time: int = 0
    time_valid: int = 0
    record: int = None


class StimulusError(Exception):
    """The stimulus asks for something the model cannot predict."""


IDLE, OPEN, DROPPED, DISCARDING = "idle", "open", "dropped", "discarding"
LIVE = ("open", "queued", "output")

# Window for a burst's end, which depends on the testbench and on library RMW
AXI_MIN_EXTRA = 2
AXI_MAX_PER_BEAT = 16
AXI_MAX_EXTRA = 64


def axi_window(length):
    """Return the cycles after its take within which a burst of ``length + 1`` beats ends."""
    return AXI_MAX_PER_BEAT * (length + 1) + AXI_MAX_EXTRA


WLAST_MODES = ("last", "late", "none")
RETRY_MODES = ("first", "second")


class Block:
    """Cycle model of the whole block from cycle 0, the first cycle after setup."""

    def __init__(self, params, tables, kcode=0, e_low=0, e_high=FIELD_20, enable=1):
        self.params = params
        self.tables = tables.copy()
        self.shadow = {"enable": enable, "kcode": min(kcode, KLOG_MAX), "e_low": e_low,
                       "e_high": e_high, "load_req": 0}
        self.active = (enable, min(kcode, KLOG_MAX), e_low, e_high)
        self.counters = {name: 0 for name in COUNTER_NAMES[:-1]}
        self.snapshot = {name: 0 for name in COUNTER_NAMES}
        self.sequence = itertools.count()
        self.clear_pipeline()

    def clear_pipeline(self):
        self.state = IDLE
        self.open_event = None
        self.slots = 0
        self.credits = 0
        self.credits_before = 0
        self.pending = 0
        self.order = deque()
        self.held = None
        self.last_take = None
        self.engine_free = 0
        self.fifo = deque()
        self.schedule = []
        self.effects = []
        self.load_ready = False
        self.gate_before = False

    def reset_registers(self):
        self.shadow = {"enable": 0, "kcode": 0, "e_low": 0, "e_high": FIELD_20, "load_req": 0}
        self.active = (0, 0, 0, FIELD_20)
        self.counters = {name: 0 for name in self.counters}
        self.snapshot = {name: 0 for name in COUNTER_NAMES}

    # Stimulus
    def run(self, commands, sink_seed=None, every_cycle=False):
        """Play ``commands`` and return a ``Run``.

        Quiet stretches are skipped unless ``every_cycle`` is set, which gives
        the same results much more slowly.
        """
        commands = sorted(commands, key=lambda command: command.cycle)
        ends = [command.cycle for command in commands if command.kind == "END"]
        if len(ends) != 1:
            raise StimulusError("the stimulus needs exactly one END")
        self.end = ends[0]
        self.beat_queue = deque(c for c in commands if c.kind == "BEAT")
        self.apb_queue = deque(c for c in commands if c.kind in ("APBW", "APBR", "POLL"))
        self.axi_queue = deque(c for c in commands if c.kind in ("AXIW", "AXIR"))
        self.attach_burst_options(commands)
        self.sink_changes = deque(c for c in commands if c.kind in ("SINK", "SINKRAND"))
        self.resets = [(c.cycle, c.args[0]) for c in commands if c.kind == "RESET"]
        self.reset_starts = {start for start, _ in self.resets}
        self.reset_edges = sorted({edge for start, length in self.resets
                                   for edge in (start, start + length + 1)})
        self.always_ready = all(c.kind == "SINK" and c.args[0] == 1 for c in self.sink_changes)
        self.sink_level = 1
        self.sink_random = None
        self.sink_checked = True
        self.sink_seed = sink_seed
        self.beat_free = 0
        self.apb_current = None
        self.apb_access = None
        self.apb_free = 0
        self.axi_known_busy = -1
        self.axi_busy_until = -1
        self.axi_holds_gate = False
        self.axi_pair_until = -1
        self.axi_bursts = []
        self.axi_retry = None
        self.unwritten = set()
        self.cut_bursts = []
        self.frames = []
        self.records = []
        self.results = []
        self.timeline = []
        t = 0
        while not (t > self.end and self.drained(t)):
            if t > self.end + 200000:
                raise StimulusError("the block does not drain after END")
            self.step(t)
            following = t + 1 if every_cycle else self.next_cycle(t)

            # Stop where a cycle-by-cycle run would stop
            if following > t + 1 and not (t + 1 > self.end and self.drained(t + 1)):
                entry = (self.slots, self.credits, self.gate(t + 1), self.load_ready, self.active,
                         sum(self.counters.values()))
                self.timeline.extend([entry] * (following - t - 1))
                t = following
            else:
                t += 1
        self.cycles = t
        self.final_counters = dict(self.counters)
        self.final_counters["SNAP_IN_FLIGHT"] = self.slots + self.credits
        self.check_port_formula()
        return Run(self)

    def attach_burst_options(self, commands):
        """Give every burst the holds queued ahead of it and check the wlast setting it meets."""
        holds = {}
        wlast = "last"
        for command in commands:
            if command.kind == "AXIHOLDW":
                holds["W"] = tuple(command.args)
            elif command.kind == "AXIHOLDR":
                holds["R"] = tuple(command.args)
            elif command.kind == "AXICUT":
                holds["cut"] = tuple(command.args)
            elif command.kind == "AXIRETRY":
                if command.args[0] not in RETRY_MODES:
                    raise StimulusError(f"AXIRETRY in cycle {command.cycle}: no mode {command.args[0]}")
            elif command.kind == "AXIHOLDRESP":
                holds["response"] = command.args[0]
            elif command.kind == "AXIWLAST":
                wlast = command.args[0]
                if wlast not in WLAST_MODES and not (isinstance(wlast, int) and wlast >= 0):
                    raise StimulusError(f"AXIWLAST in cycle {command.cycle}: no mode {wlast}")
            elif command.kind in ("AXIW", "AXIR"):
                command.holds = holds
                holds = {}
                if command.kind == "AXIW" and isinstance(wlast, int) and wlast >= command.args[2]:
                    raise StimulusError(f"AXIW in cycle {command.cycle}: wlast on beat {wlast} is "
                                        f"not before the last beat {command.args[2]}")
        if holds:
            raise StimulusError("AXI holds after the last burst")

    def drained(self, t):
        return (not self.beat_queue and self.apb_current is None and not self.apb_queue
                and not self.axi_queue and self.axi_retry is None and t > self.axi_busy_until
                and not self.schedule
                and not self.order and self.pending == 0 and not self.fifo
                and (self.held is None or self.held.launch is not None))

    def next_cycle(self, t):
        """Return the next cycle in which anything can happen after a step of cycle ``t``."""
        if self.moved or self.sink_random is not None or self.gate(t + 1) != self.gate_before:
            return t + 1

        # Cycles at which waiting work becomes due
        due = []
        if self.beat_queue:
            due.append(max(self.beat_queue[0].cycle, self.beat_free))
        if self.apb_current is not None:
            due.append(self.apb_access)
        elif self.apb_queue:
            due.append(max(self.apb_queue[0].cycle, self.apb_free))
        if self.axi_retry is not None:
            due.append(self.axi_retry[0])
        elif self.axi_queue:
            due.append(self.axi_queue[0].cycle)
        if self.sink_changes:
            due.append(self.sink_changes[0].cycle)
        if self.effects:
            due.append(self.effects[0][0])
        if self.schedule:
            due.append(self.schedule[0][0])
        held = self.held
        if held is not None:
            if held.launch is not None:
                due.append(held.launch + 5)
            elif self.credits < PKG["CREDITS"]:
                due.append(max(held.take + self.params.prep_wait, self.engine_free))
        elif self.order:
            last_take = -2 if self.last_take is None else self.last_take
            due.append(max(self.order[0].head, last_take + 2))
        if self.fifo and self.sink_level:
            due.append(self.fifo[0].write + 1)
        if due and min(due) <= t:
            return t + 1

        # Cycles at which a condition changes
        edges = [self.end + 1, self.axi_known_busy + 1, self.axi_busy_until + 1]
        edges += self.reset_edges
        following = min(due + [edge for edge in edges if edge > t], default=t + 1)
        return max(t + 1, following)

    def quiet(self, t):
        return any(start <= t <= start + length for start, length in self.resets)

    def gate(self, t):
        if self.shadow["load_req"]:
            return True

        # A burst taken while LOAD_READY is set holds the gate to its end, accepted or not
        if not self.axi_holds_gate or t > self.axi_busy_until:
            return False
        if t <= self.axi_known_busy:
            return True
        return None

    def later(self, cycle, action, event):
        heapq.heappush(self.schedule, (cycle, next(self.sequence), action, event))

    def add_effect(self, cycle, apply):
        heapq.heappush(self.effects, (cycle, next(self.sequence), apply))

    # One cycle
    def step(self, t):
        self.moved = bool(self.effects and self.effects[0][0] <= t)
        if t in self.reset_starts:
            self.reset(t)
        while self.effects and self.effects[0][0] <= t:
            heapq.heappop(self.effects)[2]()

        # Sample the state at the start of the cycle
        slots_start = self.slots
        credits_start = self.credits
        pending_start = self.pending
        gate = self.gate(t)
        load_ready = self.load_ready
        self.timeline.append((slots_start, credits_start, gate, load_ready, self.active,
                              sum(self.counters.values())))
        self.update_sink(t)
        self.claims = self.releases = self.launches = self.returns = self.writes = 0
        if self.quiet(t):
            self.moved = True

            # Restart an APB transfer that meets rst_n low, as the testbench does
            release = min(start + length for start, length in self.resets
                          if start <= t <= start + length)
            if t < release:
                if self.apb_queue and self.apb_queue[0].cycle <= t and t >= self.apb_free:
                    self.apb_free = release + 1
            else:
                self.apb_setup(t)
            self.load_ready = False
            self.credits_before = credits_start
            self.gate_before = gate
            return
        self.check_identity(t, slots_start, credits_start)

        # Port activity
        self.apb_access_step(t, slots_start, credits_start, gate, load_ready)
        self.apb_setup(t)
        self.axi_step(t, load_ready)
        if self.state == OPEN:
            if gate is None or (gate and self.gate_before is None):
                raise StimulusError(f"load gate unknown in cycle {t} with a frame open")
            if gate and not self.gate_before:
                self.fail("dropped load (abort)", "CNT_DROP_LOAD")
                self.state = DROPPED
        if self.beat_queue and self.beat_queue[0].cycle <= t and t >= self.beat_free:
            command = self.beat_queue.popleft()
            command.done = t
            self.beat_free = t + 1
            self.frame_beat(t, command, gate, slots_start)

        # Pipeline
        while self.schedule and self.schedule[0][0] <= t:
            cycle, _, action, event = heapq.heappop(self.schedule)
            if cycle != t:
                raise AssertionError("pipeline action missed its cycle")
            action(t, event)
        self.norm_step(t)
        self.launch_step(t)
        self.output_step(t)

        # Update the counts seen from the next cycle
        self.slots = slots_start + self.claims - self.releases
        self.credits = credits_start + self.launches - self.returns
        self.pending = pending_start + self.launches - self.writes
        if not 0 <= self.slots <= PKG["QUEUE_EVENTS"] or not 0 <= self.credits <= PKG["CREDITS"]:
            raise AssertionError(f"slot or credit count out of range in cycle {t}")
        self.load_ready = False if slots_start or pending_start else gate
        self.credits_before = credits_start
        self.gate_before = gate
        if self.claims or self.releases or self.launches or self.returns or self.writes:
            self.moved = True

    def reset(self, t):
        length = max(length for start, length in self.resets if start == t)
        if self.apb_current is not None:
            self.apb_queue.appendleft(self.apb_current)
            self.apb_current = None
            self.apb_free = t + length + 1

        # Apply the register writes that land in this cycle, so the gate is the one the reset meets
        while self.effects and self.effects[0][0] <= t:
            heapq.heappop(self.effects)[2]()

        # Re-offer a burst cut by reset from the second cycle after it, as the testbench does
        cut = []
        if t <= self.axi_busy_until:
            if t > self.axi_known_busy:
                raise StimulusError(f"AXI burst may or may not have ended at the reset in cycle {t}")
            cut = self.axi_bursts
        gate = self.gate(t)
        if gate is None:
            raise StimulusError(f"load gate unknown at the reset in cycle {t}")
        if gate:
            self.unwritten = {address for address, _, _ in self.tables.load_lines()}
        self.cut_bursts.extend((t, command.kind, command.cycle) for command in cut)
        for command in cut:
            command.args[5], command.args[6] = command.original
            command.holds = {}

        # A retry still waiting from an earlier reset waits for this one to end too
        if not cut and self.axi_retry is not None:
            cut = self.axi_retry[1]
        self.axi_retry = (t + length + 1, cut) if cut else None
        self.axi_known_busy = self.axi_busy_until = self.axi_pair_until = -1
        for event in self.frames:
            if event.outcome in LIVE and event.leave is None:
                event.outcome = "lost in reset"
        self.clear_pipeline()
        self.reset_registers()

    def check_identity(self, t, slots, credits):
        counters = self.counters
        left = sum(counters[name] for name in COUNTER_NAMES[1:-2]) + slots + credits
        if left % (1 << 32) != counters["CNT_ACCEPTED"]:
            raise AssertionError(f"counter identity broken in cycle {t}")

    def count(self, name):
        self.counters[name] = (self.counters[name] + 1) % (1 << 32)

    # Registers
    def register_value(self, name, slots, credits, gate, load_ready):
        shadow = self.shadow
        if name == "ID":
            return PKG["ID_VALUE"]
        if name == "PARAM":
            return self.params.register_value()
        if name == "CTRL":
            return ((shadow["enable"] << PKG["CTRL_ENABLE"])
                    | (shadow["load_req"] << PKG["CTRL_LOAD_REQ"]))
        if name == "STATUS":
            if gate is None or load_ready is None:
                raise StimulusError("STATUS read while the load gate is unknown")
            return ((int(load_ready) << PKG["STATUS_LOAD_READY"])
                    | (int(slots == 0 and credits == 0) << PKG["STATUS_IDLE"])
                    | (self.active[0] << PKG["STATUS_ENABLED"])
                    | (int(gate) << PKG["STATUS_LOAD_GATE"])
                    | (slots << PKG["STATUS_LEVEL_LSB"])
                    | (credits << PKG["STATUS_CREDITS_LSB"]))
        if name == "CFG_K":
            return shadow["kcode"]
        if name == "CFG_E_LOW":
            return shadow["e_low"]
        if name == "CFG_E_HIGH":
            return shadow["e_high"]
        if name == "ACTIVE":
            return self.active[0] | (self.active[1] << 4)
        return self.snapshot[name]

    def register_write(self, t, name, data):
        shadow = dict(self.shadow)
        if name == "CTRL":
            shadow["enable"] = data >> PKG["CTRL_ENABLE"] & 1
            shadow["load_req"] = data >> PKG["CTRL_LOAD_REQ"] & 1
        elif name == "CFG_K":
            shadow["kcode"] = min(data & 7, KLOG_MAX)
        elif name == "CFG_E_LOW":
            shadow["e_low"] = data & FIELD_20
        elif name == "CFG_E_HIGH":
            shadow["e_high"] = data & FIELD_20
        else:
            return
        self.add_effect(t + 1, lambda: self.shadow.update(shadow))
        if name != "CTRL":
            return
        if t <= self.axi_pair_until and shadow["load_req"] != self.shadow["load_req"]:
            raise StimulusError(f"LOAD_REQ changed in cycle {t} before a paired read was taken")

        # APPLY reaches first beats one cycle after the registers
        if data >> PKG["CTRL_APPLY"] & 1:
            active = (shadow["enable"], shadow["kcode"], shadow["e_low"], shadow["e_high"])
            self.add_effect(t + 2, lambda: setattr(self, "active", active))
        if data >> PKG["CTRL_SNAPSHOT"] & 1:
            self.snapshot = dict(self.counters)
            self.snapshot["SNAP_IN_FLIGHT"] = self.slots + self.credits

    def apb_setup(self, t):
        if self.apb_current is None and self.apb_queue and self.apb_queue[0].cycle <= t \
                and t >= self.apb_free:
            self.apb_current = self.apb_queue.popleft()
            self.apb_access = t + 1

    def apb_access_step(self, t, slots, credits, gate, load_ready):
        command = self.apb_current
        if command is None or t < self.apb_access:
            return
        address = command.args[0]
        name = REG_NAME.get(address & 0xFFC)
        if command.kind == "APBW":
            if name is not None:
                self.register_write(t, name, command.args[1])
        else:
            value = self.register_value(name, slots, credits, gate, load_ready) if name else 0
            if command.kind == "POLL" and value & command.args[1] != command.args[2]:
                self.apb_access = t + 2
                return
            if command.kind == "APBR":
                expected = command.args[1]
                if expected == AUTO:
                    command.args[1] = value
                elif expected != SKIP and expected != value:
                    raise StimulusError(f"APBR {address:03x} in cycle {t}: model reads {value:x}, "
                                        f"stimulus expects {expected:x}")
        command.done = t
        self.apb_current = None
        self.apb_free = t + 1

    def axi_step(self, t, load_ready):
        if self.axi_retry is not None:
            if t < self.axi_retry[0]:
                return
            bursts = self.axi_retry[1]
            self.axi_retry = None
        elif not self.axi_queue or self.axi_queue[0].cycle > t:
            return
        else:
            bursts = [self.axi_queue.popleft()]
        if t <= self.axi_busy_until:
            raise StimulusError(f"AXI burst in cycle {t} may meet the previous burst")
        if load_ready is None:
            raise StimulusError(f"AXI burst in cycle {t} while LOAD_READY is unknown")

        # AW and AR offered together are both taken, and the write runs first
        if len(bursts) == 1 and bursts[0].done is None and self.axi_queue \
                and self.axi_queue[0].cycle == bursts[0].cycle:
            bursts.append(self.axi_queue.popleft())
            bursts.sort(key=lambda command: command.kind != "AXIW")
            if [command.kind for command in bursts] != ["AXIW", "AXIR"]:
                raise StimulusError(f"AXI bursts in cycle {t} are not one write and one read")

        known = t
        until = t
        self.axi_bursts = bursts
        for command in bursts:
            if not hasattr(command, "original"):
                command.original = (command.args[5], command.args[6])
            self.axi_burst(t, command, load_ready)
            length = command.args[2]
            known += length + 1
            until += axi_window(length)
        known += AXI_MIN_EXTRA - 1
        holds = [getattr(command, "holds", {}) for command in bursts]
        if any(holds):
            if len(bursts) > 1:
                raise StimulusError(f"AXI holds on the bursts paired in cycle {t}")
            known, until = self.held_window(t, bursts[0], known, until)

        # Keep the window in which the burst may end
        self.axi_known_busy = known
        self.axi_busy_until = until
        for command in bursts:
            command.end = until if known == until else None
        self.axi_holds_gate = bool(load_ready)
        self.axi_pair_until = until if len(bursts) > 1 else -1

    def held_window(self, t, command, known, until):
        """Return the window of a burst taken in cycle ``t`` whose W beat or response is held.

        A held W beat comes no earlier than its cycle, after every earlier beat was taken. A
        held response is taken in its cycle exactly, so the burst ends there.
        """
        length = command.args[2]
        if "W" in command.holds:
            beat, start = command.holds["W"]
            if command.kind != "AXIW" or not 0 <= beat <= length or start < t:
                raise StimulusError(f"AXI burst in cycle {t}: W beat {beat} cannot be held to "
                                    f"cycle {start}")
            if beat and start <= t + axi_window(beat - 1):
                raise StimulusError(f"AXI burst in cycle {t}: W beat {beat} held to cycle {start}, "
                                    f"before beat {beat - 1} is surely taken")
            known = max(known, start + length - beat + 1)
            until = max(until, start + axi_window(length - beat))
        if "R" in command.holds:
            beat, at = command.holds["R"]
            if command.kind != "AXIR" or not 0 <= beat <= length or "response" in command.holds:
                raise StimulusError(f"AXI burst in cycle {t}: R beat {beat} cannot be held")
            if at <= t + axi_window(beat):
                raise StimulusError(f"AXI burst in cycle {t}: R beat {beat} held to cycle {at}, "
                                    f"before it is surely offered")
            known = max(known, at + length - beat)
            until = max(until, at + axi_window(length - beat))
        if "response" in command.holds:
            response = command.holds["response"]
            if response <= until:
                raise StimulusError(f"AXI burst in cycle {t}: response held to cycle {response}, "
                                    f"before it is surely offered in cycle {until}")
            known = until = response
        return known, until

    def axi_burst(self, t, command, load_ready):
        address, length, burst, size = command.args[1:5]
        refused = "load mode" if not load_ready else \
            self.tables.burst_refused(address, length, burst, size)
        response = SLVERR if refused else OKAY
        command.note = refused or "accepted"
        if command.args[5] == AUTO:
            command.args[5] = response
        elif command.args[5] != response:
            raise StimulusError(f"AXI burst in cycle {t}: model answers {response}")
        if command.kind == "AXIW":
            if len(command.args[6]) != length + 1:
                raise StimulusError("AXIW needs len + 1 data words")
            strobes = command.args[7] if len(command.args) > 7 else [0xFF] * (length + 1)
            if len(strobes) != length + 1:
                raise StimulusError("AXIW needs len + 1 strobes")
            if not refused:
                for beat, (data, strobe) in enumerate(zip(command.args[6], strobes)):
                    self.tables.write_word(address + 8 * beat, data, strobe)
                    if strobe == 0xFF:
                        self.unwritten.discard(address + 8 * beat)
        elif command.args[6] == AUTO:
            if not refused and any(address + 8 * beat in self.unwritten
                                   for beat in range(length + 1)):
                raise StimulusError(f"AXI read in cycle {t} of table words left undefined by reset")
            command.args[6] = [0 if refused else self.tables.read_word(address + 8 * beat)
                               for beat in range(length + 1)]
        command.done = t
        return refused

    # Framing
    def fail(self, outcome, counter):
        self.open_event.outcome = outcome
        self.count(counter)
        self.releases += 1
        self.open_event = None

    def frame_beat(self, t, command, gate, slots_start):
        tdata, tuser, tlast = command.args
        channel = (tuser >> 4) & 0xFF
        if channel == 0:
            reuse = 0
            if self.state == OPEN:
                self.fail("truncation (channel 0)", "CNT_ERR_TRUNC")
                reuse = 1
            self.count("CNT_ACCEPTED")
            event = Event(len(self.frames), t, self.active)
            self.frames.append(event)
            self.state = DROPPED
            if not self.active[0]:
                event.outcome = "dropped disabled"
                self.count("CNT_DROP_DISABLED")
            elif gate is None:
                raise StimulusError(f"first beat in cycle {t} while the load gate is unknown")
            elif gate:
                event.outcome = "dropped load"
                self.count("CNT_DROP_LOAD")
            elif slots_start - reuse >= PKG["QUEUE_EVENTS"]:
                event.outcome = "dropped full"
                self.count("CNT_DROP_FULL")
            else:
                self.claims += 1
                event.beats.append(command.args)
                self.open_event = event
                self.state = OPEN
            if tlast:
                if self.state == OPEN:
                    self.fail("truncation (tlast)", "CNT_ERR_TRUNC")
                self.state = IDLE
            return

        if self.state == IDLE:
            self.count("CNT_ACCEPTED")
            self.count("CNT_ERR_ORDER")
            self.frames.append(Event(len(self.frames), t, self.active, outcome="order (orphan)"))
            self.state = IDLE if tlast else DISCARDING
        elif self.state == OPEN:
            beat = len(self.open_event.beats)
            last = self.params.beats - 1
            if channel != 4 * beat:
                self.fail("order", "CNT_ERR_ORDER")
                self.state = IDLE if tlast else DISCARDING
            elif tlast and beat < last:
                self.fail("truncation (tlast)", "CNT_ERR_TRUNC")
                self.state = IDLE
            elif beat == last and not tlast:
                self.fail("length", "CNT_ERR_LENGTH")
                self.state = DISCARDING
            else:
                self.open_event.beats.append(command.args)
                if beat == last:
                    self.complete(t)
        elif tlast:
            self.state = IDLE

    def complete(self, t):
        event = self.open_event
        self.open_event = None
        self.state = IDLE
        event.last = t
        event.charges, event.stamps, event.hits = frame_channels(self.params, event.beats)
        event.calibrated, saturated = calibrate(self.tables, event.charges)
        event.energy = int(event.calibrated.sum())
        event.sat_count = int(saturated.sum())
        event.tables_version = self.tables.version
        event.outcome = "queued"
        self.later(t + 5, self.verdict, event)

    # Queue, norm and launch
    def verdict(self, t, event):
        _, _, e_low, e_high = event.config
        if energy_rejected(event.energy, e_low, e_high):
            event.outcome = "energy reject"
            self.count("CNT_ENERGY_REJECT")
            self.releases += 1
        else:
            event.head = t + 2
            self.order.append(event)

    def norm_step(self, t):
        held = self.held
        if held is not None:
            if held.launch is None or t < held.launch + 5:
                return
            self.held = None
        if not self.order or self.order[0].head > t:
            return
        if self.last_take is not None and t < self.last_take + 2:
            return
        event = self.order.popleft()
        event.take = t
        self.last_take = t
        self.held = event

    def launch_step(self, t):
        event = self.held
        params = self.params
        if event is None or event.launch is not None or t < event.take + params.prep_wait:
            return
        if t < self.engine_free or self.credits_before >= PKG["CREDITS"]:
            return
        event.launch = t
        event.outcome = "output"
        self.releases += 1
        self.launches += 1

        # Search and time with the tables of this cycle
        if self.unwritten:
            raise StimulusError(f"frame {event.number} launched while {len(self.unwritten)} "
                                f"table words are undefined after a reset in load mode")
        if self.tables.version != event.tables_version:
            raise StimulusError(f"tables changed under frame {event.number}")
        result = search(params, self.tables, event.calibrated, event.energy, event.config[1])
        event.search = result
        event.time, event.time_valid = event_time(self.tables, event.stamps, event.hits,
                                                  result.nearest)
        event.record = pack_record(result.pos_x, result.pos_y, event.time, event.time_valid,
                                   int(result.recentered), result.doi, event.sat_count,
                                   event.energy, result.nearest, result.quality)

        # Fix the decision and record cycles
        event.decision = t + params.pass_len - 1 + params.sched_g
        event.final = event.decision
        if result.recentered:
            event.final += result.repass + params.sched_g
            self.later(event.decision, self.recenter_count, event)
        self.engine_free = event.final + 1
        event.write = event.final + 2
        self.later(event.write, self.fifo_write, event)

    def recenter_count(self, t, event):
        self.count("CNT_RECENTERED")

    def fifo_write(self, t, event):
        self.writes += 1
        if len(self.fifo) >= PKG["CREDITS"]:
            raise AssertionError(f"output FIFO overflow in cycle {t}")
        self.fifo.append(event)
        self.results.append(event)

    def update_sink(self, t):
        while self.sink_changes and self.sink_changes[0].cycle <= t:
            command = self.sink_changes.popleft()
            if command.kind == "SINK":
                self.sink_level = command.args[0]
                self.sink_random = None
            else:
                percent, seed = command.args
                seed = seed if self.sink_seed is None else self.sink_seed
                self.sink_random = (percent, np.random.default_rng(seed))
                self.sink_checked = False
        if self.sink_random is not None:
            percent, rng = self.sink_random
            self.sink_level = int(rng.random() * 100 < percent)

    def output_step(self, t):
        if not self.fifo or self.fifo[0].write >= t or not self.sink_level:
            return
        event = self.fifo.popleft()
        event.leave = t
        event.leave_checked = self.sink_checked
        self.returns += 1
        self.count("CNT_OUTPUT")
        self.records.append(event)

    def check_port_formula(self):
        """Check every record against the port formula, exactly when the sink never stalled."""
        params = self.params
        previous = None
        for event in self.records:
            if previous is not None and any(previous.leave < start <= event.first
                                            for start in self.reset_starts):
                previous = None
            extra = params.sched_g + event.search.repass if event.search.recentered else 0
            bound = event.last + params.l1 + extra
            formula = bound if previous is None else max(bound, previous.leave + params.ii + extra)
            if self.always_ready and formula != event.leave:
                raise AssertionError(f"port formula: frame {event.number} leaves in cycle "
                                     f"{event.leave}, formula gives {formula}")
            if event.leave < bound:
                raise AssertionError(f"frame {event.number} leaves before its latency")
            previous = event


class Run:
    """Results of one model run."""

    def __init__(self, block):
        self.block = block
        self.params = block.params
        self.records = block.records
        self.frames = block.frames
        self.counters = block.final_counters
        self.timeline = block.timeline
        self.cycles = block.cycles
        self.tables = block.tables

    def expect_lines(self):
        return [f"{event.record:032x} {event.leave if event.leave_checked else SKIP} {event.last}"
                for event in self.records]

    def neighbor_lines(self):
        lines = []
        for event in self.block.results:
            fields = [str(event.config[1])]
            for index, distance in event.search.entries:
                fields += [str(index), str(distance)]
            lines.append(" ".join(fields))
        return lines

    def stable(self, cycle, margin=3):
        """Return True when nothing a register shows changes within ``margin`` of ``cycle``."""
        if cycle - margin < 0 or cycle + margin >= len(self.timeline):
            return False
        window = self.timeline[cycle - margin:cycle + margin + 1]
        return all(entry == window[0] and entry[2] is not None for entry in window)

    def load_ready_rise(self, after):
        """Return the first cycle from ``after`` on with LOAD_READY set."""
        for cycle in range(after, len(self.timeline)):
            if self.timeline[cycle][3]:
                return cycle
        return None
