"""Histogrammer reference model."""

import math
import os
import re

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
REPO = os.path.normpath(os.path.join(HERE, "..", "..", ".."))
PACKAGE = os.path.join(REPO, "rtl", "hist", "thy_hist_pkg.sv")

MASK32 = (1 << 32) - 1
MASK40 = (1 << 40) - 1
NEVER = 1 << 62


class ModelError(Exception):
    pass


# Package constants
def read_package(path=PACKAGE):
    """Return the register offsets and integer constants of the package."""
    text = open(path).read()
    values = {}
    for name, number in re.findall(r"localparam\s+logic\s*\[[^\]]*\]\s*(REG_\w+)\s*=\s*12'h([0-9A-Fa-f]+)",
                                   text):
        values[name] = int(number, 16)
    for name, number in re.findall(r"localparam\s+int\s+unsigned\s+(\w+)\s*=\s*(\d+)\s*;", text):
        values[name] = int(number)
    for name, number in re.findall(r"localparam\s+int\s+unsigned\s+(\w+)\s*=\s*32'h([0-9A-Fa-f]+)\s*;",
                                   text):
        values[name] = int(number, 16)
    table = re.search(r"ATAN_TABLE\s*=\s*\{([^}]*)\}", text)
    values["ATAN_TABLE"] = [int(v) for v in re.findall(r"28'd(\d+)", table.group(1))][::-1]
    values["HIST_ID"] = int(re.search(r"HIST_ID\s*=\s*32'h([0-9A-Fa-f_]+)", text).group(1)
                            .replace("_", ""), 16)
    return values


PKG = read_package()
REG = {name[4:]: value for name, value in PKG.items() if name.startswith("REG_")}

STAGES = 22
ATAN = [round(math.atan(2.0 ** -i) * 2 ** 27 / math.pi) for i in range(STAGES)]
GAIN = math.prod(math.sqrt(1 + 2.0 ** (-2 * i)) for i in range(STAGES))

# Reject causes in priority order, as the frame counters list them
CAUSES = ("KIND", "MODULE", "POINT", "RING", "PLANE", "RADIAL", "TOF", "RANGE")
BINNED = 0

# Bank states of the package's bank_state_e
DIRTY, CLEARING, CLEAN, ACTIVE, DRAINING, CLOSED = range(6)
STATE_NAMES = ("dirty", "clearing", "clean", "active", "draining", "closed")

GLOBAL_COUNTERS = ("DISCARDED", "SWAPS", "SWAP_IGNORED", "OVERRUNS", "SWAP_CANCELLED",
                   "HELD_CYCLES", "PROTOCOL_ERRORS", "CLEAR_ERRORS")
FRAME_COUNTERS = ("RECORDS", "PROMPT", "DELAYED") + tuple("REJECT_" + c for c in CAUSES) + (
    "WRITTEN", "SATURATED", "LOST", "TIME_FIRST", "TIME_LAST", "OUTSTANDING")

UPDATE_DEPTH = 64
CLEAR_BYTES = 256
PAGE = 4096


class Build:
    """One parameter set of the block."""

    NAMES = {"default": (64, 16, 128), "small": (4, 16, 16), "wide": (16, 32, 64),
             "odd": (13, 16, 48)}

    def __init__(self, name, pending, bin_w, rings_max):
        self.name = name
        self.pending = pending
        self.bin_w = bin_w
        self.rings_max = rings_max
        self.lanes = 128 // bin_w
        self.bin_bytes = bin_w // 8
        self.bin_max = (1 << bin_w) - 1
        self.plane_entries = 2 * rings_max - 1

    @classmethod
    def named(cls, name):
        if name not in cls.NAMES:
            raise ModelError(f"unknown build {name}, expected one of {', '.join(cls.NAMES)}")
        return cls(name, *cls.NAMES[name])

    def defines(self):
        return (f"THY_HIST_PENDING={self.pending} THY_HIST_BIN_W={self.bin_w} "
                f"THY_HIST_RINGS_MAX={self.rings_max}")

    def drain_bound(self, read_latency, write_latency):
        return 64 + (UPDATE_DEPTH + 64) * (read_latency + write_latency + 2 * self.pending + 64)

    def param(self):
        return self.pending | (0x100 if self.bin_w == 32 else 0) | (self.rings_max << 16)


BUILDS = tuple(Build.NAMES)


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


# Register map
# Configuration registers (C) with their field widths
CONFIG = {
    "MODULE_ENABLE_LO": 32, "MODULE_ENABLE_HI": 32, "DOI_SCALE": 12, "DOI_OFFSET": 18,
    "ANGLES": 10, "RADIAL": 10, "RADIAL_SCALE": 24, "RADIAL_CENTER": 16, "RINGS": 8,
    "Z_MIN": 22, "RING_SCALE": 24, "TOF_BINS": 8, "TOF_SCALE": 24, "TOF_CENTER": 16,
    "TOF_DT_SCALE": 24, "KIND_STRIDE": 32, "TOF_STRIDE": 32, "PLANE_STRIDE": 32,
    "ANGLE_STRIDE": 32, "BANK0_BASE_LO": 32, "BANK0_BASE_HI": 8, "BANK1_BASE_LO": 32,
    "BANK1_BASE_HI": 8, "BANK_SIZE_LO": 32, "BANK_SIZE_HI": 8,
}
# Configuration registers that do not reset to 0
RESET = {"ANGLES": 1}


def reset_config():
    """Return the configuration registers as reset leaves them."""
    return {name: RESET.get(name, 0) for name in CONFIG}


# Registers that software can write at any time, with their read masks
FREE = {"MODULE_SELECT": 0x3F, "MODULE_ORIGIN_X": 0xFFFFF, "MODULE_ORIGIN_Y": 0xFFFFF,
        "MODULE_AXIS": MASK32, "MODULE_DEPTH": MASK32, "MODULE_AXIAL": 0x800FFFFF,
        "PLANE_SELECT": 0xFF, "IRQ_ENABLE": 0x7F}
WRITE_ONLY = ("CLEAR", "MODULE_WRITE", "PLANE_DATA")
READ_ONLY = ("ID", "PARAM", "STATUS")
SIGNED = {"DOI_SCALE": 12, "DOI_OFFSET": 18, "RADIAL_CENTER": 16, "Z_MIN": 22,
          "TOF_CENTER": 16}

ADDRESS_NAMES = {value: name for name, value in REG.items()
                 if name not in ("CNT_BASE", "FRAME_BASE")}


def counter_address(name, bank=None):
    if bank is None:
        return REG["CNT_BASE"] + 4 * GLOBAL_COUNTERS.index(name)
    return REG["FRAME_BASE"] + 0x80 * bank + 4 * FRAME_COUNTERS.index(name)


def decode_counter(address):
    """Return (name, bank) of a counter address, bank None for a global one, or None."""
    base = REG["CNT_BASE"]
    if base <= address < base + 4 * len(GLOBAL_COUNTERS):
        return GLOBAL_COUNTERS[(address - base) // 4], None
    for bank in (0, 1):
        base = REG["FRAME_BASE"] + 0x80 * bank
        if base <= address < base + 4 * len(FRAME_COUNTERS):
            return FRAME_COUNTERS[(address - base) // 4], bank
    return None


# Record fields
def record_word(time, module_a, module_b, dt, kind, side_a, side_b, extra=0):
    """Pack a record; each side is (pos_x, pos_y, doi, energy)."""
    word = (time & MASK32) | (module_a & 63) << 32 | (module_b & 63) << 38
    word |= (dt & 0xFFFFF) << 44 | (kind & 1) << 64 | (extra & 0xFF) << 65
    for lsb, (pos_x, pos_y, doi, energy) in ((80, side_a), (144, side_b)):
        single = (pos_x & 0xFFFF) | (pos_y & 0xFFFF) << 16 | (doi & 63) << 32
        single |= (energy & 0xFFFFF) << 38
        word |= single << lsb
    return word


def decode_records(words):
    """Return a dict of NumPy arrays of every field of the records."""
    count = len(words)
    fields = {name: np.zeros(count, dtype=np.int64) for name in
              ("time", "module_a", "module_b", "dt", "kind", "x_a", "y_a", "doi_a", "x_b",
               "y_b", "doi_b")}
    for index, word in enumerate(words):
        fields["time"][index] = word & MASK32
        fields["module_a"][index] = (word >> 32) & 63
        fields["module_b"][index] = (word >> 38) & 63
        fields["dt"][index] = signed(word >> 44, 20)
        fields["kind"][index] = (word >> 64) & 1
        fields["x_a"][index] = (word >> 80) & 0xFFFF
        fields["y_a"][index] = (word >> 96) & 0xFFFF
        fields["doi_a"][index] = (word >> 112) & 63
        fields["x_b"][index] = (word >> 144) & 0xFFFF
        fields["y_b"][index] = (word >> 160) & 0xFFFF
        fields["doi_b"][index] = (word >> 176) & 63
    return fields


class Geometry:
    """Frozen configuration that decides the bin of a record."""

    def __init__(self, regs, modules, planes, build):
        self.build = build
        self.regs = dict(regs)
        self.value = {name: (signed(regs[name], SIGNED[name]) if name in SIGNED else regs[name])
                      for name in CONFIG}
        self.enables = regs["MODULE_ENABLE_LO"] | regs["MODULE_ENABLE_HI"] << 32
        self.modules = [None if entry is None else tuple(entry) for entry in modules]
        self.plane_valid = np.array([entry is not None and entry[1] for entry in planes],
                                    dtype=bool)
        self.plane_offset = np.array([0 if entry is None else entry[0] for entry in planes],
                                     dtype=np.int64)
        self.bases = (regs["BANK0_BASE_LO"] | regs["BANK0_BASE_HI"] << 32,
                      regs["BANK1_BASE_LO"] | regs["BANK1_BASE_HI"] << 32)
        self.size = regs["BANK_SIZE_LO"] | regs["BANK_SIZE_HI"] << 32

    def table(self):
        """Return the module table as arrays, unknown entries as zeros and a known mask."""
        rows = np.zeros((64, 8), dtype=np.int64)
        known = np.zeros(64, dtype=bool)
        for index, entry in enumerate(self.modules):
            if entry is not None:
                rows[index] = entry
                known[index] = True
        return rows, known

    def points(self, module, pos_x, pos_y, doi):
        """Return the scanner points (px, py, pz) of one side."""
        rows, _ = self.table()
        entry = rows[module]
        origin_x, origin_y, axis_x, axis_y, depth_x, depth_y, axial, negate = entry.T
        x = pos_x * 4
        y = pos_y * 4
        depth = self.value["DOI_SCALE"] * doi + self.value["DOI_OFFSET"]
        px = origin_x + ((x * axis_x + depth * depth_x + (1 << 13)) >> 14)
        py = origin_y + ((x * axis_y + depth * depth_y + (1 << 13)) >> 14)
        pz = np.where(negate == 1, axial - y, axial + y)
        return px, py, pz

    def bins(self, words, kinds_enabled=(1, 1)):
        """Return per record (cause, kind, tof, plane, angle, radial, offset); cause 0 is
        binned, otherwise the 1-based index of CAUSES."""
        fields = decode_records(words)
        return self.bins_of(fields, kinds_enabled)

    def bins_of(self, fields, kinds_enabled):
        count = len(fields["time"])
        value = self.value
        cause = np.zeros(count, dtype=np.int64)

        def reject(mask, number):
            cause[(cause == 0) & mask] = number

        # Kind and modules
        kind = fields["kind"]
        reject(((kind == 0) & (kinds_enabled[0] == 0)) | ((kind == 1) & (kinds_enabled[1] == 0)),
               1)
        module_a = fields["module_a"]
        module_b = fields["module_b"]
        enabled = np.array([(self.enables >> m) & 1 for m in range(64)], dtype=bool)
        reject((module_a == module_b) | ~enabled[module_a] | ~enabled[module_b], 2)
        _, known = self.table()
        unknown = (cause == 0) & ~(known[module_a] & known[module_b])
        if unknown.any():
            raise ModelError(f"{int(unknown.sum())} records reach the module table at an entry "
                             "that was never written")

        # Points and fold
        px1, py1, pz1 = self.points(module_a, fields["x_a"], fields["y_a"], fields["doi_a"])
        px2, py2, pz2 = self.points(module_b, fields["x_b"], fields["y_b"], fields["doi_b"])
        for point in (px1, py1, pz1, px2, py2, pz2):
            if ((cause == 0) & ((point < -(1 << 21)) | (point >= (1 << 21)))).any():
                raise ModelError("a point does not fit 22 signed bits")
        dx = px2 - px1
        dy = py2 - py1
        reject((dx == 0) & (dy == 0), 3)
        fold = (dy < 0) | ((dy == 0) & (dx < 0))
        px1, px2 = np.where(fold, px2, px1), np.where(fold, px1, px2)
        py1, py2 = np.where(fold, py2, py1), np.where(fold, py1, py2)
        pz1, pz2 = np.where(fold, pz2, pz1), np.where(fold, pz1, pz2)
        dx = np.where(fold, -dx, dx)
        dy = np.where(fold, -dy, dy)
        dt = np.where(fold, -fields["dt"], fields["dt"])

        # CORDIC
        phi, length, t1, s = cordic(dx, dy, px1, py1)

        # Rings and plane
        rings = value["RINGS"]
        ring1 = ((pz1 - value["Z_MIN"]) * value["RING_SCALE"]) >> 30
        ring2 = ((pz2 - value["Z_MIN"]) * value["RING_SCALE"]) >> 30
        reject((ring1 < 0) | (ring1 >= rings) | (ring2 < 0) | (ring2 >= rings), 4)
        index = np.clip(ring2 - ring1 + self.build.rings_max - 1, 0, self.build.plane_entries - 1)
        plane = self.plane_offset[index] + ring1 + ring2
        reject(~self.plane_valid[index] | (plane < 0), 5)

        # Angle, radial and TOF
        angles = value["ANGLES"]
        angle = np.clip((phi * angles) >> 27, 0, max(angles - 1, 0))
        radial = ((s * value["RADIAL_SCALE"]) >> 40) + value["RADIAL_CENTER"]
        reject((radial < 0) | (radial >= value["RADIAL"]), 6)
        middle = t1 + (length >> 1)
        shift = (dt * value["TOF_DT_SCALE"]) >> 4
        tof = np.array([((int(m) * value["TOF_SCALE"]) >> 40) for m in (middle - shift)],
                       dtype=np.int64) + value["TOF_CENTER"]
        reject((tof < 0) | (tof >= value["TOF_BINS"]), 7)

        # Offset
        offset = (kind * value["KIND_STRIDE"] + tof * value["TOF_STRIDE"]
                  + plane * value["PLANE_STRIDE"] + angle * value["ANGLE_STRIDE"]
                  + radial * self.build.bin_bytes)
        reject((offset < 0) | (offset >= self.size), 8)
        return {"cause": cause, "kind": kind, "tof": tof, "plane": plane, "angle": angle,
                "radial": radial, "offset": offset, "ring1": ring1, "ring2": ring2,
                "time": fields["time"]}

    def address(self, bank, offset):
        address = (self.bases[bank] + offset) & MASK40
        word = address >> 4
        lane = (address >> (self.build.bin_bytes.bit_length() - 1)) % self.build.lanes
        return word, lane


def cordic(dx, dy, px1, py1, check=True):
    """Vectoring CORDIC of the specification, on NumPy int64 arrays."""
    x = dy * 64
    y = -dx * 64
    z = np.full(np.shape(dx), 1 << 26, dtype=np.int64)
    u = py1 * 64
    v = -px1 * 64
    for i in range(STAGES):
        up = y >= 0
        x, y, z, u, v = (np.where(up, x + (y >> i), x - (y >> i)),
                         np.where(up, y - (x >> i), y + (x >> i)),
                         np.where(up, z + ATAN[i], z - ATAN[i]),
                         np.where(up, u + (v >> i), u - (v >> i)),
                         np.where(up, v - (u >> i), v + (u >> i)))
        if check:
            for value in (x, y, u, v):
                if ((value < -(1 << 31)) | (value >= (1 << 31))).any():
                    raise ModelError(f"a CORDIC value overflows 32 bits at stage {i}")
    return z, x, u, v


# Memory images
def lane_values(data, build):
    """Split 128-bit words (Python ints) into a (words, lanes) array of lane values."""
    lanes = build.lanes
    out = np.zeros((len(data), lanes), dtype=np.int64)
    mask = build.bin_max
    for index, word in enumerate(data):
        for lane in range(lanes):
            out[index, lane] = (word >> (lane * build.bin_w)) & mask
    return out


def pack_lanes(values, build):
    word = 0
    for lane, value in enumerate(values):
        word |= int(value) << (lane * build.bin_w)
    return word


# Run inputs
class Access:
    """One completed APB access as the monitor saw it."""

    def __init__(self, cycle, write, address, data=0, rdata=0, pslverr=0, line=0):
        self.cycle = cycle
        self.write = write
        self.address = address & 0xFFC
        self.data = data
        self.rdata = rdata
        self.pslverr = pslverr
        self.line = line

    def text(self):
        name = ADDRESS_NAMES.get(self.address)
        if name is None:
            counter = decode_counter(self.address)
            name = (f"{counter[0]}[{counter[1]}]" if counter and counter[1] is not None
                    else counter[0] if counter else f"0x{self.address:03x}")
        if self.write:
            return f"write {name} 0x{self.data:08x} at {self.cycle}"
        return f"read {name} at {self.cycle}"


class ErrorRange:
    def __init__(self, kind, first, last, low, high):
        self.kind = kind
        self.first = first
        self.last = last
        self.low = low
        self.high = high

    def touches(self, low, high):
        return low < self.high and self.low < high


class Inputs:
    """Everything the model reads from a test folder."""

    def __init__(self, build):
        self.build = build
        self.resets = []
        self.takes = []
        self.frames = []
        self.accesses = []
        self.bank_lines = []
        self.images = {}
        self.strays = []
        self.irq = []
        self.presets = {}
        self.errors = []
        self.read_wait = None
        self.write_wait = None
        self.memory_ready = False
        self.end = NEVER - 1


# Frames
class Frame:
    """The records of one bank from activation to close."""

    def __init__(self, bank, geometry, kinds, start):
        self.bank = bank
        self.geometry = geometry
        self.kinds = kinds
        self.start = start
        self.cycles = []
        self.words = []
        self.drain = None
        self.close = None
        self.result = None
        self.result_count = 0
        self.error_possible = False
        self.shortfall = None
        self.saturating = False
        self.base_words = {}
        self.abandoned = None

    def evaluate(self):
        if self.result is None or self.result_count != len(self.words):
            self.result = self.geometry.bins(self.words, self.kinds)
            self.result_count = len(self.words)
        return self.result

    def count_before(self, cycle):
        return int(np.searchsorted(np.array(self.cycles, dtype=np.int64), cycle, side="left"))

    def counts(self, limit=None):
        """Return the prompt, delayed and per-cause counts of the first ``limit`` records."""
        result = self.evaluate()
        cause = result["cause"][:limit]
        kind = result["kind"][:limit]
        values = {"PROMPT": int(((cause == 0) & (kind == 0)).sum()),
                  "DELAYED": int(((cause == 0) & (kind == 1)).sum())}
        for number, name in enumerate(CAUSES, 1):
            values["REJECT_" + name] = int((cause == number).sum())
        return values

    def lanes(self):
        """Return {word: {lane: count}} of the binned records."""
        result = self.evaluate()
        binned = result["cause"] == 0
        table = {}
        if binned.any():
            for offset in result["offset"][binned]:
                word, lane = self.geometry.address(self.bank, int(offset))
                table.setdefault(word, {}).setdefault(lane, 0)
                table[word][lane] += 1
        return table

    def final(self, build):
        """Return the frame counters once the bank has closed without error."""
        values = {"RECORDS": len(self.words)}
        values.update(self.counts())
        binned = values["PROMPT"] + values["DELAYED"]
        written = 0
        for word, lanes in self.lanes().items():
            base = self.base_words.get(word, 0)
            for lane, count in lanes.items():
                start = (base >> (lane * build.bin_w)) & build.bin_max
                written += max(0, min(count, build.bin_max - start))
        values["WRITTEN"] = written
        values["SATURATED"] = binned - written
        values["LOST"] = 0
        values["OUTSTANDING"] = 0
        return values


class Snapshot:
    """The counters copied by one SNAPSHOT."""

    def __init__(self, cycle, values, frames):
        self.cycle = cycle
        self.values = values
        self.frames = frames
        self.seen = {0: {}, 1: {}}


class Run:
    def __init__(self):
        self.failures = []
        self.notes = []
        self.exact = 0
        self.bounded = 0
        self.identities = 0
        self.images = 0
        self.image_words = 0
        self.drain_margin = None
        self.drains = 0
        self.frames = []
        self.clears = []
        self.swaps = []
        self.unpromised = None
        self.accesses = []
        self.takes = []

    def fail(self, text):
        self.failures.append(text)


DISCARD_WINDOW = 128


class Model:
    """Replays the monitor files against the specification."""

    def __init__(self, build):
        self.build = build
        self.run = Run()
        self.modules = [None] * 64
        self.planes = [None] * build.plane_entries
        self.staging = {}
        self.reset_state(0)
        self.seen = [None, None]
        self.in_reset = False
        self.predict = False

    def fail(self, text):
        self.run.fail(text)

    # Reset
    def reset_state(self, cycle):
        self.regs = reset_config()
        self.regs.update({name: 0 for name in FREE})
        self.enable = 0
        self.ctrl_bank = 0
        self.prompt = 0
        self.delayed = 0
        self.bank = [DIRTY, DIRTY]
        self.status_bank = 0
        self.pending = False
        self.pending_since = None
        self.refusal = 0
        self.counters = {name: 0 for name in GLOBAL_COUNTERS}
        self.held = 0
        self.frames = [None, None]
        self.snapshot = Snapshot(cycle, dict(self.counters), [None, None])
        self.snapshot.zero = True
        self.irq_events = []
        self.protocol = False
        self.last_discard = -NEVER
        self.clear_info = [None, None]
        self.clean_words = [None, None]
        self.planes = [None if entry is None else (entry[0], False) for entry in self.planes]
        self.geometry = None
        self.clear_failures = []
        self.strays_taken = []

    # Register values
    def base(self, bank):
        name = f"BANK{bank}_BASE"
        return self.regs[name + "_LO"] | self.regs[name + "_HI"] << 32

    def size(self):
        return self.regs["BANK_SIZE_LO"] | self.regs["BANK_SIZE_HI"] << 32

    def joint_rules(self, bank):
        """Return the failed joint-rule bits for an ENABLE naming ``bank``."""
        failed = 0
        if not self.align_ok():
            failed |= 1 << PKG["STATUS_REFUSE_ALIGN"]
        if not self.overlap_ok():
            failed |= 1 << PKG["STATUS_REFUSE_OVERLAP"]
        strides = [self.regs[name] for name in ("KIND_STRIDE", "TOF_STRIDE", "PLANE_STRIDE",
                                                 "ANGLE_STRIDE")]
        if any(stride % self.build.bin_bytes for stride in strides):
            failed |= 1 << PKG["STATUS_REFUSE_STRIDE"]
        if self.bank[bank] != CLEAN:
            failed |= 1 << PKG["STATUS_REFUSE_BANK"]
        return failed

    def align_ok(self):
        values = (self.base(0), self.base(1), self.size())
        return all(value and value % PAGE == 0 for value in values)

    def overlap_ok(self):
        size = self.size()
        base0, base1 = self.base(0), self.base(1)
        if base0 + size > 1 << 40 or base1 + size > 1 << 40:
            return False
        return base0 + size <= base1 or base1 + size <= base0

    def idle(self, cycle):
        """Return True, False or None when the cycle leaves it to timing."""
        if any(state in (DRAINING, CLEARING) for state in self.bank):
            return False

        # Records of the active frame may still be in flight at any distance
        if self.enable:
            frame = self.frames[self.status_bank]
            return True if frame is None or not frame.words else None
        if cycle - self.last_discard <= DISCARD_WINDOW:
            return None
        return True

    def status(self, cycle):
        """Return (value, don't-care mask) of STATUS in ``cycle``."""
        idle = self.idle(cycle)
        value = (1 if idle else 0) | self.status_bank << 1 | (1 if self.pending else 0) << 2
        value |= self.bank[0] << 4 | self.bank[1] << 8
        value |= self.refusal
        value |= (1 if self.protocol else 0) << PKG["STATUS_PROTOCOL"]
        care_not = 0 if idle is not None else 1

        # The specification names no active bank while disabled
        if not self.enable:
            care_not |= 1 << PKG["STATUS_ACTIVE_BANK"]
        if self.errors_started(cycle):
            care_not |= 1 << PKG["STATUS_ERROR0"] | 1 << PKG["STATUS_ERROR1"]
        if self.run.unpromised is not None:
            care_not |= 0x3F7 | 0xF << 16 | 3 << 20
        return value, care_not

    def errors_started(self, cycle):
        return any(error.first <= cycle for error in self.inputs.errors)

    def irq_status(self, cycle):
        """Return (value, don't-care mask) of IRQ_STATUS in ``cycle``."""
        value = 0
        care_not = 0
        for bit, visible, level in self.irq_events:
            if visible <= cycle:
                value = value | 1 << bit if level else value & ~(1 << bit)
            if abs(visible - cycle) <= 1 and level:
                care_not |= 1 << bit
        if self.errors_started(cycle):
            care_not |= 1 << PKG["IRQ_BUS_ERROR"]
        if self.run.unpromised is not None:
            care_not |= 0x1F
        return value, care_not

    def raise_irq(self, bit, visible):
        self.irq_events.append((bit, visible, 1))

    # Counters
    def take_snapshot(self, cycle):
        values = dict(self.counters)
        values["HELD_CYCLES"] = self.held + (cycle - self.pending_since
                                             if self.pending and cycle > self.pending_since else 0)
        values["PROTOCOL_ERRORS"] = sum(1 for c in self.strays_taken if c < cycle)
        self.snapshot = Snapshot(cycle, values, list(self.frames))
        self.snapshot.zero = False
        self.snapshot.clear_errors = self.clear_error_bounds(cycle)

    def clear_error_bounds(self, cycle):
        """Return the range of clears ended with an error that a snapshot in ``cycle``
        holds, the edge of the bank's change to dirty left open by one cycle."""
        low = high = 0
        for end in self.clear_failures:
            if end < cycle:
                low += 1
            if end <= cycle + 1:
                high += 1
        return low, high

    def counter_expect(self, name, bank):
        """Return (low, high) of a counter read from the current snapshot."""
        snapshot = self.snapshot
        if snapshot.zero:
            return 0, 0
        if bank is None:
            if name == "CLEAR_ERRORS":
                return snapshot.clear_errors
            value = snapshot.values[name]
            return value, value
        frame = snapshot.frames[bank]
        if frame is None:
            return 0, 0
        cycle = snapshot.cycle
        records = frame.count_before(cycle)
        if name == "RECORDS":
            return records, records
        if name in ("TIME_FIRST", "TIME_LAST"):
            if records == 0:
                return 0, 0
            word = frame.words[0 if name == "TIME_FIRST" else records - 1]
            return word & MASK32, word & MASK32
        settled = frame.close is not None and frame.close <= cycle
        if settled and not frame.error_possible:
            value = frame.final(self.build)[name]
            return value, value
        counts = frame.counts(records)
        binned = counts["PROMPT"] + counts["DELAYED"]
        if name in counts:
            if settled:
                return counts[name], counts[name]
            return 0, counts[name]
        if name == "OUTSTANDING":
            return (0, 0) if settled else (0, records)
        if name == "LOST" and not frame.error_possible:
            return 0, 0
        return 0, binned

    def check_identities(self, snapshot, bank, values):
        rejects = sum(values["REJECT_" + name] for name in CAUSES)
        retired = values["WRITTEN"] + values["SATURATED"] + values["LOST"]
        binned = values["PROMPT"] + values["DELAYED"]
        self.run.identities += 1
        if values["OUTSTANDING"] != (values["RECORDS"] - rejects - retired) & MASK32:
            self.fail(f"snapshot at {snapshot.cycle}, bank {bank}: OUTSTANDING "
                      f"{values['OUTSTANDING']} differs from RECORDS - rejects - written - "
                      f"saturated - lost = {values['RECORDS'] - rejects - retired}")
        if binned + rejects > values["RECORDS"] or retired > binned:
            self.fail(f"snapshot at {snapshot.cycle}, bank {bank}: counter identities broken, "
                      f"records {values['RECORDS']}, binned {binned}, rejected {rejects}, "
                      f"retired {retired}")
        frame = snapshot.frames[bank]
        if (frame is not None and frame.close is not None and frame.close <= snapshot.cycle
                and frame.shortfall is not None and not frame.saturating
                and values["LOST"] != frame.shortfall):
            self.fail(f"snapshot at {snapshot.cycle}, bank {bank}: LOST {values['LOST']} but the "
                      f"image is {frame.shortfall} increments short")

    # Replay
    def begin(self, inputs, predict=False):
        self.inputs = inputs
        self.predict = predict
        self.reset_start = 0
        self.lr = inputs.read_wait
        self.lw = inputs.write_wait
        self.started = False

    def replay(self, inputs):
        """Run the model over every cycle of the monitor files."""
        self.begin(inputs)
        spans = sorted(inputs.resets)
        takes = {}
        for cycle, word in inputs.takes:
            if cycle in takes:
                self.fail(f"two records taken at {cycle}")
            takes[cycle] = word
        frames = set(inputs.frames)
        writes = {}
        reads = {}
        for access in inputs.accesses:
            if access.cycle in writes or access.cycle in reads:
                self.fail(f"two APB accesses complete at {access.cycle}")
            (writes if access.write else reads)[access.cycle] = access
        reads_by_sample = {access.cycle - 1: access for access in reads.values()}
        bank_lines = {}
        for cycle, bank, state in inputs.bank_lines:
            bank_lines.setdefault(cycle, []).append((bank, state))
        strays = {cycle: (kind, ident) for cycle, kind, ident in inputs.strays}
        starts = {start: end for start, end in spans}
        after = {end + 1 for _, end in spans}
        span = None
        for cycle in range(0, inputs.end + 1):
            if cycle in starts:
                span = (cycle, starts[cycle])
            elif span is not None and cycle > span[1]:
                span = None
            access = writes.get(cycle) or reads.get(cycle)
            self.step(cycle, span is not None, cycle in after, bank_lines.get(cycle, []),
                      takes.get(cycle), cycle in frames, writes.get(cycle),
                      reads_by_sample.get(cycle), strays.get(cycle), access is not None)
        self.end_frames(inputs.end, "the end of the run")
        return self.run

    def step(self, cycle, in_reset, first_after, lines, take, frame_high, write, sampled, stray,
             completed=False):
        """Advance the model over one cycle; ``write`` completes in it and ``sampled`` is a
        read whose setup cycle it is."""
        run = self.run
        for bank, state in lines:
            self.seen[bank] = state
        if in_reset:
            if not self.in_reset:
                self.end_frames(cycle, "reset")
                self.reset_state(cycle)
                self.reset_start = cycle
                run.unpromised = None
                self.started = True
            self.in_reset = True
            if take is not None:
                self.fail(f"record taken at {cycle} in reset")
            if completed:
                self.fail(f"APB access completed at {cycle} in reset")
            if stray is not None:
                self.fail(f"stray response taken at {cycle} in reset")
            return
        self.in_reset = False
        if not self.started:
            return
        if not first_after:
            self.follow_banks(cycle, lines)

        # Take a pending swap once the standby bank is clean
        swap_now = self.pending and self.bank[1 - self.status_bank] == CLEAN

        # Snapshot and reads sampled in this cycle
        decision = None
        if write is not None:
            decision = self.decide_write(cycle, write)
        if sampled is not None:
            self.check_read(cycle, sampled)
        if completed and first_after:
            self.fail(f"APB access completed at {cycle}, the first cycle after reset")

        # Record taken
        if take is not None:
            if first_after:
                self.fail(f"record taken at {cycle}, the first cycle after reset")
            if self.pending:
                self.fail(f"record taken at {cycle} while a swap is pending")
            run.takes.append(cycle)
            if self.enable:
                frame = self.frames[self.status_bank]
                frame.cycles.append(cycle)
                frame.words.append(take)
            else:
                self.counters["DISCARDED"] = (self.counters["DISCARDED"] + 1) & MASK32
                self.last_discard = cycle

        # Stray response
        if stray is not None:
            self.protocol = True
            self.strays_taken.append(cycle)
            self.raise_irq(PKG["IRQ_PROTOCOL"], cycle + 1)
            if run.unpromised is None:
                run.unpromised = cycle
                run.notes.append(f"stray {stray[0]} with ID {stray[1]} taken at {cycle}: banks "
                                 "and frame counters are not compared from here, as the "
                                 "specification makes no promise")

        # Swap requests, a frame pulse and a SWAP write in one cycle being one
        swap_write = decision is not None and decision.get("swap_request")
        swap_bit = (decision is not None and decision.get("swap_bit")
                    and not decision["refused"])
        if frame_high or swap_bit:
            disable = decision is not None and decision.get("disable")
            if self.enable and (swap_write or frame_high) and not disable:
                if self.pending:
                    self.counters["OVERRUNS"] = (self.counters["OVERRUNS"] + 1) & MASK32
                    self.raise_irq(PKG["IRQ_OVERRUN"], cycle + 1)
                elif self.bank[1 - self.status_bank] == CLEAN:
                    swap_now = True
                else:
                    self.pending = True
                    self.pending_since = cycle + 1
            else:
                self.counters["SWAP_IGNORED"] = (self.counters["SWAP_IGNORED"] + 1) & MASK32

        # End of cycle updates
        if write is not None:
            self.apply_write(cycle, write, decision)
        if swap_now and self.enable:
            self.take_swap(cycle)

    def follow_banks(self, cycle, lines):
        """Apply the timing-decided bank changes seen at ``cycle`` and compare the rest."""
        run = self.run
        for bank, state in lines:
            model = self.bank[bank]
            if state == model:
                continue
            if model == CLEARING and state in (CLEAN, DIRTY):
                self.finish_clear(cycle, bank, state)
            elif model == DRAINING and state == CLOSED:
                self.close(cycle, bank)
            elif run.unpromised is not None:
                self.bank[bank] = state
            else:
                self.fail(f"bank {bank} became {STATE_NAMES[state]} at {cycle}, the model has it "
                          f"{STATE_NAMES[model]}")
                self.bank[bank] = state
        for bank in (0, 1):
            if self.seen[bank] is not None and self.seen[bank] != self.bank[bank]:
                if run.unpromised is None:
                    self.fail(f"bank {bank} is {STATE_NAMES[self.seen[bank]]} at {cycle}, the "
                              f"model has it {STATE_NAMES[self.bank[bank]]}")
                self.bank[bank] = self.seen[bank]

    def finish_clear(self, cycle, bank, state):
        info = self.clear_info[bank]
        self.bank[bank] = state
        if info is not None:
            info["end"] = cycle
            info["state"] = state
            self.check_clear_time(info)
            self.run.clears.append(info)
        if state == CLEAN:
            self.raise_irq(PKG["IRQ_CLEARED0"] + bank, cycle)
            base, size = info["base"], info["size"]
            self.clean_words[bank] = {address >> 4: data for address, data
                                      in self.inputs.presets.items()
                                      if base <= address < base + size}
        else:
            self.clean_words[bank] = None
            self.clear_failures.append(cycle)

    def check_clear_time(self, info):
        """Check a clear against the W beats it needs and the rate the specification
        promises when the memory is always ready."""
        bursts = info["size"] // CLEAR_BYTES
        start = info["start"]

        # Bank 1 waits for a clear of bank 0 that runs
        other = self.clear_info[1 - info["bank"]]
        if info["bank"] == 1 and other is not None and other["start"] <= start and (
                other["end"] is None or other["end"] > start):
            start = other["end"] if other["end"] is not None else start
        took = info["end"] - start
        if took < bursts * 16:
            self.fail(f"clear of bank {info['bank']} finished at {info['end']}, {took} cycles "
                      f"after it began, too soon for {bursts} bursts of 16 beats")
        ready = self.inputs.memory_ready
        if ready and self.lw is not None and info["state"] == CLEAN:
            most = bursts * max(24, (self.lw + 16) / 8) + self.lw + 200
            info["bound"] = most
            if took > most:
                self.fail(f"clear of bank {info['bank']} took {took} cycles for {bursts} "
                          f"bursts, more than the {int(most)} that the clear's rate allows")

    def close(self, cycle, bank):
        self.bank[bank] = CLOSED
        self.raise_irq(PKG["IRQ_CLOSED0"] + bank, cycle)
        frame = self.frames[bank]
        if frame is None or frame.drain is None:
            return
        frame.close = cycle
        bound = None
        if self.lr is not None and self.lw is not None:
            bound = self.build.drain_bound(self.lr, self.lw)
            margin = frame.drain + bound - cycle
            self.run.drains += 1
            if self.run.drain_margin is None or margin < self.run.drain_margin:
                self.run.drain_margin = margin
            if margin < 0:
                self.fail(f"bank {bank} closed at {cycle}, {cycle - frame.drain} cycles after it "
                          f"began draining, past the drain bound of {bound}")
        else:
            self.fail("mon_end.txt gives no read_wait and write_wait, so the drain bound "
                      "cannot be checked")
        image = self.inputs.images.get((cycle, bank))
        if self.run.unpromised is not None:
            return
        if image is None:
            self.fail(f"no image of bank {bank} at its close at {cycle}")
            return
        self.check_image(frame, image)

    def end_frames(self, cycle, why):
        for bank in (0, 1):
            frame = self.frames[bank]
            if frame is not None and frame.close is None and why == "reset":
                frame.abandoned = cycle
            if frame is not None and frame.close is None and frame.words:
                self.run.notes.append(f"bank {bank}: frame of {len(frame.words)} records from "
                                      f"{frame.start} not closed before {why}")

    def take_swap(self, cycle):
        old = self.status_bank
        new = 1 - old
        if self.pending:
            self.held += cycle - self.pending_since + 1
            self.pending = False
        self.bank[old] = DRAINING
        self.frames[old].drain = cycle + 1
        self.start_frame(new, cycle + 1)
        self.status_bank = new
        self.counters["SWAPS"] = (self.counters["SWAPS"] + 1) & MASK32
        self.run.swaps.append(cycle)

    def start_frame(self, bank, cycle):
        self.bank[bank] = ACTIVE
        frame = Frame(bank, self.geometry, (self.prompt, self.delayed), cycle)
        words = self.clean_words[bank]
        frame.base_words = dict(words) if words else {}
        size = self.geometry.size
        base = self.geometry.bases[bank]
        frame.error_possible = any(error.touches(base, base + size) and error.last >= cycle
                                   for error in self.inputs.errors)
        self.frames[bank] = frame
        self.run.frames.append(frame)

    # APB writes
    def decide_write(self, cycle, access):
        """Decide whether a write is refused, check pslverr and take a snapshot."""
        address = access.address
        data = access.data
        name = ADDRESS_NAMES.get(address)
        decision = {"name": name}
        refused = False
        idle = self.idle(cycle)
        if name is None:
            refused = decode_counter(address) is None
        elif name == "CTRL":
            enable = data & 1
            fields = ((data >> 1) & 1, (data >> 2) & 1, (data >> 3) & 1)
            change = fields != (self.ctrl_bank, self.prompt, self.delayed)
            decision["fields"] = fields
            decision["failed"] = 0
            if self.enable:
                refused = change
                if not refused and enable:
                    decision["swap_request"] = bool(data >> 4 & 1)
                if not refused and not enable:
                    decision["disable"] = True
            elif enable:
                failed = self.joint_rules(fields[0])
                decision["failed"] = failed
                decision["attempt"] = True
                refused = bool(failed) or idle is not True
                if idle is None and not failed:
                    refused = None
                if refused is False:
                    decision["enable"] = True
            else:
                refused = change and idle is not True
                if change and idle is None:
                    refused = None
            decision["swap_bit"] = bool(data >> 4 & 1)
        elif name == "CLEAR":
            banks = [bank for bank in (0, 1) if data >> bank & 1]
            refused = (any(self.bank[bank] not in (DIRTY, CLOSED) for bank in banks)
                       or not self.align_ok() or not self.overlap_ok())
            decision["banks"] = banks
        elif name in CONFIG or name in ("MODULE_WRITE", "PLANE_DATA"):
            refused = bool(self.enable) or idle is not True
            if not self.enable and idle is None:
                refused = None
            if name == "ANGLES" and data & 0x3FF == 0:
                refused = True
            if name == "RINGS" and data & 0xFF > self.build.rings_max:
                refused = True
            if name == "PLANE_DATA" and self.regs["PLANE_SELECT"] >= self.build.plane_entries:
                refused = True

        # Compare pslverr, following the design where timing decides
        if self.predict:
            refused = bool(refused)
            access.pslverr = int(refused)
        elif refused is None:
            refused = bool(access.pslverr)
            self.run.notes.append(f"{access.text()}: idle left to timing, the design "
                                  f"{'refused' if refused else 'took'} it")
        elif bool(access.pslverr) != refused:
            self.fail(f"{access.text()}: pslverr {access.pslverr}, the model expects "
                      f"{int(refused)}")
        decision["refused"] = refused
        if name == "CTRL" and not refused and data >> 5 & 1:
            self.take_snapshot(cycle)
        return decision

    def apply_write(self, cycle, access, decision):
        name = decision["name"]
        data = access.data
        # A refused write changes nothing but the status bits of its own ENABLE
        if name == "CTRL" and (decision.get("attempt") or not decision["refused"]):
            self.refusal = decision["failed"] if decision.get("failed") else 0
        if decision["refused"]:
            return False
        if name == "CTRL":
            if decision.get("disable"):
                if self.pending:
                    self.held += cycle - self.pending_since + 1
                    self.pending = False
                    self.counters["SWAP_CANCELLED"] = (self.counters["SWAP_CANCELLED"] + 1) & MASK32
                self.bank[self.status_bank] = DRAINING
                self.frames[self.status_bank].drain = cycle + 1
                self.enable = 0
            self.ctrl_bank, self.prompt, self.delayed = decision["fields"]
            if decision.get("enable"):
                self.enable = 1
                self.status_bank = self.ctrl_bank
                self.geometry = Geometry(self.regs, self.modules, self.planes, self.build)
                self.start_frame(self.ctrl_bank, cycle + 1)
            return True
        if name == "CLEAR":
            for bank in decision["banks"]:
                self.bank[bank] = CLEARING
                base, size = self.base(bank), self.size()
                info = {"bank": bank, "start": cycle + 1, "base": base, "size": size,
                        "end": None, "state": None}
                self.clear_info[bank] = info
                self.clean_words[bank] = None
            return True
        if name == "IRQ_STATUS":
            for bit in range(PKG["IRQ_W"]):
                if data >> bit & 1:
                    self.irq_events.append((bit, cycle + 1, 0))
            return False
        if name in FREE:
            self.regs[name] = data & FREE[name]
            return False
        if name in CONFIG:
            self.regs[name] = data & ((1 << CONFIG[name]) - 1)
            dirty = {"BANK0_BASE_LO": (0,), "BANK0_BASE_HI": (0,), "BANK1_BASE_LO": (1,),
                     "BANK1_BASE_HI": (1,), "BANK_SIZE_LO": (0, 1),
                     "BANK_SIZE_HI": (0, 1)}.get(name, ())
            for bank in dirty:
                self.bank[bank] = DIRTY
                self.clean_words[bank] = None
            return bool(dirty)
        if name == "MODULE_WRITE":
            regs = self.regs
            self.modules[regs["MODULE_SELECT"]] = (
                signed(regs["MODULE_ORIGIN_X"], 20), signed(regs["MODULE_ORIGIN_Y"], 20),
                signed(regs["MODULE_AXIS"], 16), signed(regs["MODULE_AXIS"] >> 16, 16),
                signed(regs["MODULE_DEPTH"], 16), signed(regs["MODULE_DEPTH"] >> 16, 16),
                signed(regs["MODULE_AXIAL"], 20), regs["MODULE_AXIAL"] >> 31 & 1)
            return False
        if name == "PLANE_DATA":
            self.planes[self.regs["PLANE_SELECT"]] = (signed(data, 16), bool(data >> 31 & 1))
            return False
        return False

    # APB reads
    def check_read(self, cycle, access):
        """Compare a read whose setup cycle is ``cycle``."""
        address = access.address
        name = ADDRESS_NAMES.get(address)
        counter = decode_counter(address)
        care_not = 0
        low = high = None
        pslverr = 0
        if name == "ID":
            value = PKG["HIST_ID"]
        elif name == "PARAM":
            value = self.build.param()
        elif name == "CTRL":
            value = self.enable | self.ctrl_bank << 1 | self.prompt << 2 | self.delayed << 3
        elif name == "STATUS":
            value, care_not = self.status(cycle)
        elif name == "IRQ_STATUS":
            value, care_not = self.irq_status(cycle)
        elif name in FREE or name in CONFIG:
            value = self.regs[name]
        elif name in WRITE_ONLY:
            value = 0
        elif counter is not None:
            low, high = self.counter_expect(*counter)
            value = low
            if counter[1] is not None and self.run.unpromised is not None:
                low, high = 0, MASK32
        else:
            value = 0
            pslverr = 1
        if self.predict:
            access.pslverr = pslverr
            access.rdata = high if counter is not None and counter[0] == "OUTSTANDING" else value
        if access.pslverr != pslverr:
            self.fail(f"{access.text()}: pslverr {access.pslverr}, the model expects {pslverr}")
        if low is not None:
            seen = access.rdata
            if low == high:
                self.run.exact += 1
            else:
                self.run.bounded += 1
            if not low <= seen <= high:
                expect = f"{low}" if low == high else f"{low} to {high}"
                self.fail(f"{access.text()}: read {seen}, the model expects {expect}")
            if counter[1] is not None:
                self.snapshot.seen[counter[1]][counter[0]] = seen
                if len(self.snapshot.seen[counter[1]]) == len(FRAME_COUNTERS):
                    if self.run.unpromised is None and not self.snapshot.zero:
                        self.check_identities(self.snapshot, counter[1],
                                              self.snapshot.seen[counter[1]])
                    self.snapshot.seen[counter[1]] = {}
            return
        self.run.exact += 1
        if (access.rdata & ~care_not) != (value & ~care_not):
            self.fail(f"{access.text()}: read 0x{access.rdata:08x}, the model expects "
                      f"0x{value:08x}" + (f" outside mask 0x{care_not:08x}" if care_not else ""))
        if name == "IRQ_STATUS" and not care_not:
            level = self.irq_level(access.cycle - 1)
            expected = 1 if value & self.regs["IRQ_ENABLE"] else 0
            if level is not None and level != expected:
                self.fail(f"irq is {level} at {access.cycle - 1}, IRQ_STATUS & IRQ_ENABLE is "
                          f"0x{value & self.regs['IRQ_ENABLE']:02x}")

    def irq_level(self, cycle):
        level = None
        for changed, value in self.inputs.irq:
            if changed <= cycle:
                level = value
        return level

    # Images
    def check_image(self, frame, image):
        build = self.build
        run = self.run
        geometry = frame.geometry
        base = geometry.bases[frame.bank]
        size = geometry.size
        first_word, last_word = base >> 4, (base + size) >> 4
        expected = {}
        for word, data in frame.base_words.items():
            expected[word] = data
        saturating = False
        lanes = frame.lanes()
        for word, counts in lanes.items():
            data = expected.get(word, 0)
            for lane, count in counts.items():
                shift = lane * build.bin_w
                start = (data >> shift) & build.bin_max
                total = start + count
                if total > build.bin_max:
                    saturating = True
                    total = build.bin_max
                data = (data & ~(build.bin_max << shift)) | total << shift
            expected[word] = data
        frame.saturating = saturating
        seen = {}
        for address, data in image:
            seen[address >> 4] = data
        run.images += 1
        run.image_words += len(seen)
        inside = sum(1 for word in seen if first_word <= word < last_word)
        problems = []
        if inside != last_word - first_word:
            problems.append(f"{last_word - first_word - inside} words of the bank were never "
                            "written")
        if len(seen) != inside:
            problems.append(f"{len(seen) - inside} words outside the bank")
        error_words = set()
        if frame.error_possible:
            for error in self.inputs.errors:
                if error.last >= frame.start and error.touches(base, base + size):
                    low = max(error.low, base) >> 4
                    high = (min(error.high, base + size) + 15) >> 4
                    error_words.update(range(low, high))
        shortfall = 0
        wrong = []
        for word, data in seen.items():
            want = expected.get(word, 0)
            if data == want:
                continue
            if word in error_words:
                ok = True
                start_data = frame.base_words.get(word, 0)
                for lane in range(build.lanes):
                    shift = lane * build.bin_w
                    have = (data >> shift) & build.bin_max
                    most = (want >> shift) & build.bin_max
                    least = (start_data >> shift) & build.bin_max
                    if not least <= have <= most:
                        ok = False
                    else:
                        shortfall += most - have
                if ok:
                    continue
            wrong.append(word)
        frame.shortfall = shortfall if frame.error_possible else 0
        if frame.error_possible:
            run.notes.append(f"image of bank {frame.bank} at {frame.close}: error responses "
                             f"possible, so lanes in their ranges are bounded, not exact "
                             f"({shortfall} increments short, compared with LOST)")
        if wrong:
            word = wrong[0]
            lane_text = []
            want = expected.get(word, 0)
            data = seen[word]
            for lane in range(build.lanes):
                shift = lane * build.bin_w
                a, b = (want >> shift) & build.bin_max, (data >> shift) & build.bin_max
                if a != b:
                    lane_text.append(f"lane {lane} expected {a} seen {b}")
            problems.append(f"{len(wrong)} words differ, first at 0x{word << 4:010x}: "
                            + ", ".join(lane_text[:4]))
        for text in problems:
            self.fail(f"image of bank {frame.bank} at {frame.close}: {text}")
