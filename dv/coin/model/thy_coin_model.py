"""Coincidence processor reference model."""

import bisect
import heapq
import os
import re
from collections import deque
from dataclasses import dataclass, field

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
REPO = os.path.normpath(os.path.join(HERE, "..", "..", ".."))
PKG_PATH = os.path.join(REPO, "rtl", "coin", "thy_coin_pkg.sv")

NEVER = 1 << 62
TOP = (NEVER, NEVER, NEVER)
BOTTOM = (-NEVER, -NEVER, -NEVER)
MASK20 = (1 << 20) - 1
MASK32 = (1 << 32) - 1
MASK40 = (1 << 40) - 1

COUNTERS = ["TAKEN", "DROP_BUFFER", "DROP_REGION", "DROP_DISABLED", "LATE", "EARLY", "ORDER",
            "NO_TIME", "ENERGY", "MERGED", "MEMBERS", "LONE", "PAIRS", "MULTIPLES", "OVERFLOW",
            "REFUSED", "PROMPT_RECORDS", "DELAYED_LONE", "DELAYED_PAIRS", "DELAYED_MULTIPLES",
            "DELAYED_OVERFLOW", "DELAYED_REFUSED", "DELAYED_RECORDS"]
SNAPS = ["HELD", "OPEN_MEMBERS", "NOW_LO", "NOW_HI"]
CONFIG = ["WINDOW", "DELAY", "POLICY", "LATE_LIMIT", "LEAD", "TICK", "E_LOW", "E_HIGH", "SYNC_LO",
          "SYNC_HI"]
RELOADING = ("LATE_LIMIT", "LEAD", "TICK")
RULES = ["DELAY", "OPENER", "LIMITS", "TICK", "POLICY"]
KILL, ALL_PAIRS, HIGHEST = 0, 1, 2
PROMPT, DELAYED = 0, 1

# Verdicts and the counter each one counts in
DISCARDS = {"no_time": "NO_TIME", "late": "LATE", "early": "EARLY", "order": "ORDER",
            "energy": "ENERGY"}
DROPS = {"disabled": "DROP_DISABLED", "buffer": "DROP_BUFFER", "region": "DROP_REGION"}


class ModelError(Exception):
    pass


def clog2(value):
    return max(0, (int(value) - 1).bit_length())


def width_of(count):
    return 1 if count <= 1 else clog2(count)


def signed(value, bits):
    value = int(value) & ((1 << bits) - 1)
    return value - (1 << bits) if value >> (bits - 1) else value


def read_package(path=PKG_PATH):
    """Return the literal constants of thy_coin_pkg as integers."""
    with open(path) as handle:
        source = handle.read()
    values = {}
    pattern = r"localparam\s+(?:int\s+unsigned|logic(?:\s*\[[^\]]*\])?)\s+(\w+)\s*=\s*([^;]+);"
    for name, text in re.findall(pattern, source):
        text = text.strip().replace("_", "")
        sized = re.fullmatch(r"\d+'([hdb])([0-9a-fA-F]+)", text)
        if sized:
            values[name] = int(sized.group(2), {"h": 16, "d": 10, "b": 2}[sized.group(1)])
        elif re.fullmatch(r"\d+", text):
            values[name] = int(text)

    # Fail on anything the model relies on
    needed = ["ID_VALUE", "PORT_DEPTH", "WINDOW_W", "DELAY_W", "LIMIT_W", "TICK_W", "POLICY_W",
              "ENERGY_W", "TIME_W", "IN_POS_X_LSB", "IN_POS_Y_LSB", "IN_TIME_LSB",
              "IN_TIME_VALID", "IN_DOI_LSB", "IN_ENERGY_LSB", "POS_W", "DOI_W", "DT_W",
              "MODULE_W", "SIZE_W", "REC_TIME_LSB", "REC_MODULE_A_LSB", "REC_MODULE_B_LSB",
              "REC_DT_LSB", "REC_KIND", "REC_SIZE_LSB", "REC_A_LSB", "REC_B_LSB", "RESET_WINDOW",
              "RESET_DELAY", "RESET_LATE_LIMIT", "RESET_LEAD", "RESET_TICK", "RESET_E_HIGH",
              "CTRL_ENABLE", "CTRL_SNAPSHOT", "STATUS_IDLE", "STATUS_ENABLED",
              "STATUS_SYNC_IGNORED", "PARAM_N_STREAMS_LSB", "PARAM_STREAM_DEPTH_LSB",
              "PARAM_MAX_GROUP_LSB", "PARAM_OPENER_DEPTH_LSB", "REG_ID", "REG_PARAM", "REG_CTRL",
              "REG_STATUS", "REG_CNT_STORED_BASE", "REG_CNT_DROPPED_BASE", "REG_ACCEPT_BASE"]
    needed += ["REG_" + name for name in CONFIG]
    needed += ["REG_CNT_" + name for name in COUNTERS] + ["REG_SNAP_" + name for name in SNAPS]
    needed += ["STATUS_REFUSED_" + name for name in RULES]
    if "TIME_W" in values:
        values.setdefault("SYNC_HI_W", values["TIME_W"] - 32)
    missing = [name for name in needed if name not in values]
    if missing:
        raise RuntimeError(f"{path}: constants not found: {' '.join(missing)}")
    return values


PKG = read_package()
REG = {name: PKG["REG_" + name] for name in ["ID", "PARAM", "CTRL", "STATUS"] + CONFIG}
REG.update({"CNT_" + name: PKG["REG_CNT_" + name] for name in COUNTERS})
REG.update({"SNAP_" + name: PKG["REG_SNAP_" + name] for name in SNAPS})
REGISTER_NAMES = {address: name for name, address in REG.items()}
WIDTHS = {"WINDOW": PKG["WINDOW_W"], "DELAY": PKG["DELAY_W"], "POLICY": PKG["POLICY_W"],
          "LATE_LIMIT": PKG["LIMIT_W"], "LEAD": PKG["LIMIT_W"], "TICK": PKG["TICK_W"],
          "E_LOW": PKG["ENERGY_W"], "E_HIGH": PKG["ENERGY_W"], "SYNC_LO": 32,
          "SYNC_HI": PKG["SYNC_HI_W"]}
RESETS = {"WINDOW": PKG["RESET_WINDOW"], "DELAY": PKG["RESET_DELAY"], "POLICY": 0,
          "LATE_LIMIT": PKG["RESET_LATE_LIMIT"], "LEAD": PKG["RESET_LEAD"],
          "TICK": PKG["RESET_TICK"], "E_LOW": 0, "E_HIGH": PKG["RESET_E_HIGH"], "SYNC_LO": 0,
          "SYNC_HI": 0}
STATUS_BITS = {name: PKG["STATUS_REFUSED_" + name] for name in RULES}
ENERGY_MAX = (1 << PKG["ENERGY_W"]) - 1

# Rounds of the general latency bound, each counting with the merges the last one certified
GENERAL_ROUNDS = 3

BUILDS = {
    "default": (48, 32, 8, 64),
    "small": (2, 8, 4, 16),
    "odd": (13, 16, 5, 32),
    "large": (64, 64, 16, 64),
    "layout": (4, 32, 4, 16),
}


@dataclass(frozen=True)
class Build:
    name: str
    n_streams: int
    stream_depth: int
    max_group: int
    opener_depth: int

    @staticmethod
    def named(name):
        if name not in BUILDS:
            raise ModelError(f"unknown build {name}, expected one of {', '.join(BUILDS)}")
        return Build(name, *BUILDS[name])

    @property
    def p_wait(self):
        return PKG["PORT_DEPTH"] * self.n_streams + 8

    @property
    def tree_depth(self):
        return width_of(self.n_streams)

    @property
    def lat_fixed(self):
        return self.p_wait + 2 * self.tree_depth + 16

    def param_value(self):
        return ((self.n_streams << PKG["PARAM_N_STREAMS_LSB"])
                | (self.stream_depth << PKG["PARAM_STREAM_DEPTH_LSB"])
                | (self.max_group << PKG["PARAM_MAX_GROUP_LSB"])
                | (self.opener_depth << PKG["PARAM_OPENER_DEPTH_LSB"]))

    def defs(self):
        return (f"THY_COIN_N_STREAMS={self.n_streams} THY_COIN_STREAM_DEPTH={self.stream_depth} "
                f"THY_COIN_MAX_GROUP={self.max_group} THY_COIN_OPENER_DEPTH={self.opener_depth}")

    def largest_delay(self, window):
        """Return the largest DELAY that the opener rule allows for ``window``."""
        return min((self.opener_depth - 1) * (window + 1) - window - 1,
                   (1 << PKG["DELAY_W"]) - 1)


# Singles and records
def single_word(time, valid=1, energy=8176, pos_x=0, pos_y=0, doi=0, extra=0):
    """Return the 128-bit single, with ``extra`` placed in the bits the block ignores."""
    word = ((pos_x & 0xFFFF) << PKG["IN_POS_X_LSB"]) | ((pos_y & 0xFFFF) << PKG["IN_POS_Y_LSB"])
    word |= (int(time) & MASK20) << PKG["IN_TIME_LSB"]
    word |= (int(valid) & 1) << PKG["IN_TIME_VALID"]
    word |= (doi & 0x3F) << PKG["IN_DOI_LSB"]
    word |= (energy & ENERGY_MAX) << PKG["IN_ENERGY_LSB"]
    return word | (extra & IGNORED_BITS)


def _field_mask(lsb, width):
    return ((1 << width) - 1) << lsb


USED_BITS = (_field_mask(PKG["IN_POS_X_LSB"], 16) | _field_mask(PKG["IN_POS_Y_LSB"], 16)
             | _field_mask(PKG["IN_TIME_LSB"], 20) | _field_mask(PKG["IN_TIME_VALID"], 1)
             | _field_mask(PKG["IN_DOI_LSB"], PKG["DOI_W"])
             | _field_mask(PKG["IN_ENERGY_LSB"], PKG["ENERGY_W"]))
IGNORED_BITS = ((1 << 128) - 1) & ~USED_BITS


@dataclass(frozen=True)
class Payload:
    pos_x: int
    pos_y: int
    doi: int
    energy: int

    @staticmethod
    def of(word):
        return Payload((word >> PKG["IN_POS_X_LSB"]) & 0xFFFF,
                       (word >> PKG["IN_POS_Y_LSB"]) & 0xFFFF,
                       (word >> PKG["IN_DOI_LSB"]) & ((1 << PKG["DOI_W"]) - 1),
                       (word >> PKG["IN_ENERGY_LSB"]) & ENERGY_MAX)

    def side(self):
        return (self.pos_x | (self.pos_y << 16) | (self.doi << 32)
                | (self.energy << (32 + PKG["DOI_W"])))

    @staticmethod
    def of_side(value):
        return Payload(value & 0xFFFF, (value >> 16) & 0xFFFF,
                       (value >> 32) & ((1 << PKG["DOI_W"]) - 1),
                       (value >> (32 + PKG["DOI_W"])) & ENERGY_MAX)


def record_word(kind, size, x, y, delay):
    """Return the 256-bit record of the pair (x, y), x earlier in group order."""
    time_x = x.u
    time_y = y.u - (delay if kind == DELAYED else 0)
    if y.stream < x.stream:
        side_a, side_b, time_a, time_b = y, x, time_y, time_x
    else:
        side_a, side_b, time_a, time_b = x, y, time_x, time_y
    word = (time_x & MASK32) << PKG["REC_TIME_LSB"]
    word |= side_a.stream << PKG["REC_MODULE_A_LSB"]
    word |= side_b.stream << PKG["REC_MODULE_B_LSB"]
    word |= ((time_b - time_a) & ((1 << PKG["DT_W"]) - 1)) << PKG["REC_DT_LSB"]
    word |= kind << PKG["REC_KIND"]
    word |= min(size, 255) << PKG["REC_SIZE_LSB"]
    word |= side_a.payload.side() << PKG["REC_A_LSB"]
    word |= side_b.payload.side() << PKG["REC_B_LSB"]
    return word


def record_fields(word):
    """Return the fields of a 256-bit record as a dict."""
    module_mask = (1 << PKG["MODULE_W"]) - 1
    return {
        "time": (word >> PKG["REC_TIME_LSB"]) & MASK32,
        "module_a": (word >> PKG["REC_MODULE_A_LSB"]) & module_mask,
        "module_b": (word >> PKG["REC_MODULE_B_LSB"]) & module_mask,
        "dt": signed(word >> PKG["REC_DT_LSB"], PKG["DT_W"]),
        "kind": (word >> PKG["REC_KIND"]) & 1,
        "size": (word >> PKG["REC_SIZE_LSB"]) & 0xFF,
        "a": Payload.of_side((word >> PKG["REC_A_LSB"]) & ((1 << 64) - 1)),
        "b": Payload.of_side((word >> PKG["REC_B_LSB"]) & ((1 << 64) - 1)),
        "reserved": word & RESERVED_BITS,
    }


SIDE_USED = 32 + PKG["DOI_W"] + PKG["ENERGY_W"]
RESERVED_BITS = (_field_mask(PKG["REC_SIZE_LSB"] + PKG["SIZE_W"],
                             PKG["REC_A_LSB"] - PKG["REC_SIZE_LSB"] - PKG["SIZE_W"])
                 | _field_mask(PKG["REC_A_LSB"] + SIDE_USED, 64 - SIDE_USED)
                 | _field_mask(PKG["REC_B_LSB"] + SIDE_USED, 64 - SIDE_USED)
                 | _field_mask(PKG["REC_B_LSB"] + 64, 256 - PKG["REC_B_LSB"] - 64))


def describe_record(word):
    f = record_fields(word)
    kind = "delayed" if f["kind"] else "prompt"
    return (f"{kind} time {f['time']} modules {f['module_a']},{f['module_b']} dt {f['dt']} "
            f"size {f['size']} energies {f['a'].energy},{f['b'].energy}")


# Waveforms seen at the ports
class Levels:
    """A 0/1 level over cycles, from its changes."""

    def __init__(self, changes, initial=1):
        self.cycles = []
        self.values = []
        level = initial
        for cycle, value in sorted(changes, key=lambda change: change[0]):
            if value != level:
                self.cycles.append(cycle)
                self.values.append(value)
                level = value
        self.initial = initial
        self.low = []
        start = None if initial else 0
        for cycle, value in zip(self.cycles, self.values):
            if value == 0 and start is None:
                start = cycle
            elif value == 1 and start is not None:
                self.low.append((start, cycle - 1))
                start = None
        if start is not None:
            self.low.append((start, NEVER))
        self.low_starts = [span[0] for span in self.low]

    def at(self, cycle):
        index = bisect.bisect_right(self.cycles, cycle) - 1
        return self.initial if index < 0 else self.values[index]

    def high_throughout(self, first, last):
        """Return True when the level is 1 in every cycle of [first, last]."""
        index = bisect.bisect_right(self.low_starts, last) - 1
        return index < 0 or self.low[index][1] < first

    def first_high_run(self, start, length):
        """Return the first cycle c >= start with the level 1 throughout [c, c + length]."""
        cycle = start
        while True:
            index = bisect.bisect_right(self.low_starts, cycle + length) - 1
            if index < 0 or self.low[index][1] < cycle:
                return cycle
            cycle = self.low[index][1] + 1
            if cycle >= NEVER:
                return NEVER


class Resets:
    """Spans of rst_n low, END inclusive."""

    def __init__(self, spans):
        merged = []
        for start, end in sorted(spans):
            if merged and start <= merged[-1][1] + 1:
                merged[-1] = (merged[-1][0], max(merged[-1][1], end))
            else:
                merged.append((start, end))
        self.spans = merged
        self.starts = [span[0] for span in merged]

    def span_at(self, cycle):
        index = bisect.bisect_right(self.starts, cycle) - 1
        return self.spans[index] if index >= 0 else None

    def in_reset(self, cycle):
        span = self.span_at(cycle)
        return span is not None and cycle <= span[1]

    def blocked(self, cycle):
        """Return True in reset and in the first cycle after it, when no port takes a transfer."""
        span = self.span_at(cycle)
        return span is not None and cycle <= span[1] + 1

    def epoch(self, cycle):
        return bisect.bisect_right(self.starts, cycle)

    def next_start(self, cycle):
        index = bisect.bisect_left(self.starts, cycle)
        return self.starts[index] if index < len(self.starts) else NEVER

    def any_in(self, first, last):
        index = bisect.bisect_right(self.starts, last) - 1
        return index >= 0 and self.spans[index][1] >= first


def take_cycles(streams, resets, n_streams):
    """Return the takes (cycle, stream, word) of the stimulus lines (cycle, stream, word).

    Every port is ready outside reset and the first cycle after it, so a single is taken at
    the first such cycle from its offer on."""
    previous = [-1] * n_streams
    takes = []
    for cycle, stream, word in streams:
        if stream >= n_streams:
            raise ModelError(f"stream {stream} at cycle {cycle} is not below N_STREAMS")
        take = max(cycle, previous[stream] + 1)
        while resets.blocked(take):
            take = resets.span_at(take)[1] + 2
        previous[stream] = take
        takes.append((take, stream, word))
    takes.sort(key=lambda item: (item[0], item[1]))
    return takes


# APB accesses
@dataclass
class Access:
    cycle: int
    write: bool
    addr: int
    data: int = 0
    strb: int = 0xF
    rdata: int = None
    pslverr: int = None
    poll: tuple = None
    line: int = 0
    expect: object = None
    expect_err: int = None
    unknown: int = 0
    snapshot: object = None
    sampled: int = None


@dataclass
class Command:
    cycle: int
    kind: str
    addr: int
    data: int = 0
    strb: int = 0xF
    mask: int = 0
    value: int = 0
    limit: int = 0
    line: int = 0


class ApbReplay:
    """Accesses as the monitor saw them, in order."""

    def __init__(self, accesses):
        self.accesses = accesses
        self.index = 0

    def peek(self):
        return self.accesses[self.index].cycle if self.index < len(self.accesses) else NEVER

    def reading(self):
        """Return whether the next access is a read."""
        return self.index < len(self.accesses) and not self.accesses[self.index].write

    def pop(self):
        self.index += 1
        return self.accesses[self.index - 1]

    def done(self, access, model):
        pass


class ApbDriver:
    """Accesses predicted from the stimulus, with polls answered by the model."""

    def __init__(self, commands, resets):
        self.commands = commands
        self.resets = resets
        self.index = 0
        self.previous = -1
        self.poll_start = None
        self.log = []

    def peek(self):
        if self.index >= len(self.commands):
            return NEVER
        command = self.commands[self.index]
        access = max(command.cycle, self.previous + 1) + 1
        while self.resets.blocked(access):
            access = self.resets.span_at(access)[1] + 2
        return access

    def reading(self):
        """Return whether the next access is a read."""
        return self.index < len(self.commands) and self.commands[self.index].kind != "W"

    def pop(self):
        command = self.commands[self.index]
        access = Access(self.peek(), command.kind == "W", command.addr, command.data, command.strb,
                        line=command.line)
        if command.kind == "P":
            access.poll = (command.mask, command.value, False)
            if self.poll_start is None:
                self.poll_start = access.cycle
        return access

    def done(self, access, model):
        self.previous = access.cycle
        self.log.append(access)
        command = self.commands[self.index]
        if command.kind != "P":
            self.index += 1
            return
        value = model.estimate(access)
        if (value & command.mask) == command.value:
            access.poll = (command.mask, command.value, True)
            access.rdata = value
            self.index += 1
            self.poll_start = None
        elif access.cycle - self.poll_start >= command.limit:
            model.fail(f"poll of {access.addr:03x} at line {command.line} never matches "
                       f"within {command.limit} cycles")
            self.index += 1
            self.poll_start = None


def align_apb(commands, seen):
    """Pair the monitor's accesses with the stimulus lines, return (accesses, errors)."""
    accesses = []
    errors = []
    position = 0
    previous = -1
    for command in commands:
        while True:
            if position >= len(seen):
                errors.append(f"apb.txt line {command.line}: no access in mon_apb.txt")
                return accesses, errors
            access = seen[position]
            position += 1
            wanted = command.kind == "W"
            if access.write != wanted or access.addr != command.addr:
                errors.append(f"mon_apb.txt access at {access.cycle} does not match apb.txt line "
                              f"{command.line}")
                return accesses, errors
            if access.cycle < max(command.cycle, previous + 1) + 1:
                errors.append(f"access at {access.cycle} for apb.txt line {command.line} "
                              "is too early")
            if wanted and (access.data != command.data or access.strb != command.strb):
                errors.append(f"write at {access.cycle} carries other data than apb.txt line "
                              f"{command.line}")
            previous = access.cycle
            access.line = command.line
            accesses.append(access)
            if command.kind != "P":
                break
            final = (access.rdata & command.mask) == command.value
            access.poll = (command.mask, command.value, final)
            if final:
                break
    if position < len(seen):
        errors.append(f"mon_apb.txt has {len(seen) - position} accesses past the stimulus")
    return accesses, errors


@dataclass
class Trace:
    """What the ports saw: the model's only input."""
    resets: Resets
    takes: list
    syncs: list
    sink: Levels
    apb: object
    records: list = field(default_factory=list)
    end: int = 0


# Model objects
@dataclass(eq=False)
class Single:
    index: int
    cycle: int
    stream: int
    word: int
    seq: int
    rst: int
    session: object = None
    u: int = 0
    verdict: str = None
    grant: int = None
    payload: Payload = None
    fate_lo: int = None
    fate_hi: int = None
    merge_lo: int = None
    merge_hi: int = None

    @property
    def key(self):
        return (self.u, self.stream, self.seq)

    @property
    def time40(self):
        return self.u & MASK40


@dataclass(eq=False)
class Group:
    kind: int
    opener: Single
    members: list
    session: object
    close: int = 0
    size: int = 0
    kept: list = None
    overflow: int = 0
    records: list = None
    refused: int = 0
    after: Single = None
    c0: int = 0
    deadlines: list = None
    applicable: list = None
    estimate: int = 0
    close_lo: int = 0
    close_hi: int = NEVER
    count_hi: int = NEVER
    index: int = 0
    optional: bool = False
    general: int = None
    latest: int = None
    paced: bool = True

    @property
    def last(self):
        return self.members[-1] if self.members else self.opener


@dataclass(eq=False)
class Record:
    word: int
    kind: int
    group: Group
    number: int
    pair: tuple
    deadline: int = NEVER
    applicable: bool = False
    seen: int = None


class Work:
    """The work that the general latency bound counts, each item with the span of cycles in
    which it may happen and its cost: one per merged single and closed delayed group, two per
    record sent and pair lookup refused."""

    def __init__(self, items):
        items = np.array(items, dtype=np.int64).reshape(-1, 3)
        if not len(items):
            items = np.array([[NEVER, NEVER, 0]], dtype=np.int64)
        lo, hi, cost = items[:, 0], np.maximum(items[:, 0], items[:, 1]), items[:, 2]
        order = np.argsort(lo, kind="stable")
        self.lo = lo[order]
        self.lo_sums = np.cumsum(cost[order])
        order = np.argsort(hi, kind="stable")
        self.hi = hi[order]
        self.hi_sums = np.cumsum(cost[order])

        # Per distinct start, the cycle less the work begun by then, and its minimum from there on
        last = np.flatnonzero(np.append(self.lo[1:] != self.lo[:-1], True))
        self.starts = self.lo[last]
        self.begun = self.lo_sums[last]
        slack = self.starts - self.begun
        self.least_slack = np.minimum.accumulate(slack[::-1])[::-1]

    @staticmethod
    def up_to(keys, sums, cycle):
        index = int(np.searchsorted(keys, cycle, side="right"))
        return int(sums[index - 1]) if index else 0

    def between(self, first, last):
        """Return the most work that can happen in the cycles [first, last]."""
        return (self.up_to(self.lo, self.lo_sums, last)
                - self.up_to(self.hi, self.hi_sums, first - 1))

    def latest(self, c0, fixed):
        """Return the last cycle t >= c0 with t <= c0 + fixed + between(c0, t).

        A record leaves by C0 + LAT_FIXED plus the work from C0 until it leaves, so no later
        cycle can be its leaving cycle.
        """
        limit = c0 + fixed - self.up_to(self.hi, self.hi_sums, c0 - 1)
        first = int(np.searchsorted(self.starts, c0, side="left"))
        index = int(np.searchsorted(self.least_slack, limit, side="right")) - 1
        if index >= first:
            following = int(self.starts[index + 1]) - 1 if index + 1 < len(self.starts) else NEVER
            return min(following, limit + int(self.begun[index]))
        following = int(self.starts[first]) - 1 if first < len(self.starts) else NEVER
        return min(following, limit + self.up_to(self.lo, self.lo_sums, c0 - 1))


class Session:
    """One stretch of constant configuration and time base."""

    def __init__(self, model, start, now0, rst):
        self.model = model
        self.build = model.build
        self.start = start
        self.now0 = now0
        self.rst = rst
        regs = model.regs
        self.window = regs["WINDOW"]
        self.delay = regs["DELAY"]
        self.policy = regs["POLICY"]
        self.late_limit = regs["LATE_LIMIT"]
        self.lead = regs["LEAD"]
        self.tick = regs["TICK"]
        self.e_low = regs["E_LOW"]
        self.e_high = regs["E_HIGH"]
        self.accept = tuple(model.accept)
        self.end = NEVER
        n = self.build.n_streams
        self.pending = [[] for _ in range(n)]
        self.pending_head = [0] * n
        self.candidates = [[] for _ in range(n)]
        self.candidate_cycles = [[] for _ in range(n)]
        self.heap = []
        self.merged_times = []
        self.open = None
        self.fifo = deque()
        self.groups = []
        self.closed = {PROMPT: [], DELAYED: []}
        self.close_times = {PROMPT: [], DELAYED: []}
        self.record_sums = {PROMPT: [0], DELAYED: [0]}
        self.certain = []
        self.certain_heap = []
        self.certain_max = BOTTOM
        self.stored = []
        self.last_stored = None
        self.finalized = -NEVER
        self.estimate = 0
        self.backlog = 0
        self.index = {}
        self.work = None
        self.merge_work = []
        self.merge_free = -NEVER
        self.merge_times = []
        self.merge_ends = []

        # Place each sink stall where the floor stands when it starts
        for first, last in model.sink.low:
            if last >= start:
                first = max(first, start)
                heapq.heappush(self.merge_work, (self.floor(first),
                                                 min(NEVER, (last - first + 1) * self.tick)))

    # Time base
    def now(self, cycle):
        return self.now0 + self.tick * (cycle - self.start)

    def floor(self, cycle):
        return self.now(cycle) - self.late_limit - self.build.p_wait * self.tick

    def first_cycle_above(self, value):
        """Return the first cycle c of the session with now(c) > value."""
        if self.tick == 0:
            return NEVER
        steps = (value - self.now0) // self.tick + 1
        return self.start + max(0, steps)

    def first_floor_at_least(self, value):
        """Return the first cycle c of the session with floor(c) >= value."""
        if self.tick == 0:
            return NEVER
        offset = value + self.late_limit + self.build.p_wait * self.tick - self.now0
        return self.start + max(0, -(-offset // self.tick))

    # Store
    def store(self, single):
        stream = single.stream
        self.pending[stream].append(single.key)
        heapq.heappush(self.heap, (single.key, single.index, single))
        self.stored.append(single)
        if self.last_stored is None or single.key > self.last_stored.key:
            self.last_stored = single
        payload = single.payload
        self.index.setdefault((stream, single.u & MASK32, payload), []).append(single)

    def pending_count(self, stream):
        return len(self.pending[stream]) - self.pending_head[stream]

    def drop_certain(self, frontier):
        for stream, keys in enumerate(self.pending):
            head = self.pending_head[stream]
            while head < len(keys) and keys[head] <= frontier:
                head += 1
            if head > 64 and head * 2 > len(keys):
                del keys[:head]
                head = 0
            self.pending_head[stream] = head

    def add_certain(self, cycle, key):
        """Note that every stored single up to ``key`` in merge order has left by ``cycle``."""
        self.certain.append((cycle, key))
        heapq.heappush(self.certain_heap, (cycle, key))

    def frontier(self, cycle):
        while self.certain_heap and self.certain_heap[0][0] <= cycle:
            key = heapq.heappop(self.certain_heap)[1]
            if key > self.certain_max:
                self.certain_max = key
        return self.certain_max

    # Merge and groups
    def finalize(self, limit):
        """Merge every stored single below time ``limit`` and close the groups it decides."""
        if limit <= self.finalized:
            return
        self.finalized = limit
        closing = []
        window = self.window
        delay = self.delay
        while self.heap and self.heap[0][0][0] < limit:
            single = heapq.heappop(self.heap)[2]

            # Delayed unit first, so a new opener is compared only against older ones
            while self.fifo and single.u > self.fifo[0].opener.u + delay + window:
                group = self.fifo.popleft()
                group.after = single
                closing.append(group)
            if self.fifo and single.u >= self.fifo[0].opener.u + delay:
                self.fifo[0].members.append(single)

            # Prompt unit
            if self.open is not None and single.u - self.open.opener.u > window:
                self.open.after = single
                closing.append(self.open)
                self.open = None
            if self.open is None:
                self.open = Group(PROMPT, single, [single], self)
                self.fifo.append(Group(DELAYED, single, [], self))
            else:
                self.open.members.append(single)
            self.merged_times.append(single.u)
            heapq.heappush(self.merge_work, (single.u, self.tick))

        # Close by bound
        if self.open is not None and self.open.opener.u + window < limit:
            closing.append(self.open)
            self.open = None
        while self.fifo and self.fifo[0].opener.u + delay + window < limit:
            closing.append(self.fifo.popleft())

        # Evaluate in close order, then time the records once every earlier close is known
        closing.sort(key=lambda group: (self.close_of(group), group.kind))
        for group in closing:
            self.evaluate(group)
        self.pace(limit)
        for group in closing:
            self.time_group(group)

    def pace(self, limit):
        """Run the merged stream on the time axis up to ``limit``: one cycle per single, one per
        pair of a multiple under ALL_PAIRS, which holds the merged stream that long, and every
        cycle of a sink stall."""
        while self.merge_work and self.merge_work[0][0] < limit:
            time, cost = heapq.heappop(self.merge_work)
            self.merge_free = max(self.merge_free, time) + cost
            self.merge_times.append(time)
            self.merge_ends.append(self.merge_free)

    def keeps_pace(self, low):
        """Return True when the merged stream has caught up with every single and pair hold from
        before time ``low`` within a cycle of it, so that the work after C0 is the traffic near
        a group whose bound reads back to ``low``."""
        index = bisect.bisect_left(self.merge_times, low)
        return index == 0 or self.merge_ends[index - 1] <= low + self.tick

    def close_of(self, group):
        if group.kind == PROMPT:
            return group.opener.u + self.window
        return group.opener.u + self.delay + self.window

    def evaluate(self, group):
        build = self.build
        group.close = self.close_of(group)
        if group.kind == PROMPT:
            group.size = len(group.members)
            group.kept = group.members[:build.max_group]
            group.overflow = group.size - len(group.kept)
            pairs = self.prompt_pairs(group.kept)
        else:
            group.size = 1 + len(group.members)
            group.kept = [group.opener] + group.members[:build.max_group - 1]
            group.overflow = group.size - len(group.kept)
            pairs = self.delayed_pairs(group.kept)
        group.records = []
        for first, second in pairs:
            x, y = group.kept[first], group.kept[second]
            low, high = sorted((x.stream, y.stream))
            if (self.accept[low] >> high) & 1:
                word = record_word(group.kind, group.size, x, y, self.delay)
                group.records.append(Record(word, group.kind, group, len(group.records), (x, y)))
            else:
                group.refused += 1
        group.index = len(self.closed[group.kind])
        self.closed[group.kind].append(group)
        self.close_times[group.kind].append(group.close)
        sums = self.record_sums[group.kind]
        sums.append(sums[-1] + len(group.records) + group.refused)
        if self.policy == ALL_PAIRS and len(group.kept) >= 3:
            heapq.heappush(self.merge_work, (group.close,
                                             (len(group.records) + group.refused) * self.tick))
        self.groups.append(group)

    def prompt_pairs(self, kept):
        size = len(kept)
        if size < 2:
            return []
        if size == 2:
            return [(0, 1)]
        if self.policy == ALL_PAIRS:
            return [(i, j) for i in range(size) for j in range(i + 1, size)]
        if self.policy == HIGHEST:
            first = max(range(size), key=lambda i: (kept[i].payload.energy, -i))
            rest = [i for i in range(size) if i != first]
            second = max(rest, key=lambda i: (kept[i].payload.energy, -i))
            return [tuple(sorted((first, second)))]
        return []

    def delayed_pairs(self, kept):
        size = len(kept)
        if size < 2:
            return []
        if size == 2:
            return [(0, 1)]
        if self.policy == ALL_PAIRS:
            return [(0, j) for j in range(1, size)]
        if self.policy == HIGHEST:
            best = max(range(1, size), key=lambda i: (kept[i].payload.energy, -i))
            return [(0, best)]
        return []

    def count_between(self, times, low, high):
        return bisect.bisect_right(times, high) - bisect.bisect_left(times, low)

    def records_between(self, kind, low, high):
        times = self.close_times[kind]
        sums = self.record_sums[kind]
        return sums[bisect.bisect_right(times, high)] - sums[bisect.bisect_left(times, low)]

    def time_group(self, group):
        """Work out the specification's latency bound of the group's records."""
        build = self.build
        model = self.model
        close = group.close
        low = close - build.lat_fixed * self.tick
        group.c0 = self.first_cycle_above(close + self.late_limit)
        singles = self.count_between(self.merged_times, low, close)
        openers = self.count_between(self.close_times[DELAYED], low, close)
        others = (self.records_between(PROMPT, low, close)
                  + self.records_between(DELAYED, low, close) - len(group.records))
        group.deadlines = []
        group.applicable = []
        for number in range(max(1, len(group.records))):
            deadline = group.c0 + build.lat_fixed + singles + 2 * (others + number) + openers
            group.deadlines.append(deadline)
            group.applicable.append(model.bound_applies(group.c0, deadline, self))
        for record in group.records:
            record.deadline = group.deadlines[record.number]
            record.applicable = group.applicable[record.number]

        # Count the group's singles as merged by its first deadline, where the bound read from
        # the ports holds. Elsewhere only the general bound, worked out once the run is known,
        # certifies them.
        group.paced = self.keeps_pace(low)
        if group.paced and group.applicable[0] and (group.kind == PROMPT or group.records):
            group.general = group.deadlines[0]
            self.add_certain(group.deadlines[0], group.last.key)

        # Guess when the group is done, for polls in predictions only. A backlog after a stall
        # drains at the latency bound's rates, one cycle per merged single and two per record,
        # because the merge waits behind the records and nothing promises more.
        extra = build.lat_fixed + singles + 2 * (others + len(group.records)) + openers
        start = model.sink.first_high_run(group.c0, extra)
        group.estimate = min(NEVER, start + extra)
        cost = 2 * len(group.records) + (len(group.members) if group.kind == PROMPT else 0)
        self.backlog = max(self.backlog, group.estimate) + cost
        self.estimate = max(self.estimate, group.estimate, min(NEVER, self.backlog))

    def close_all(self):
        self.finalize(NEVER)

    def close_rest(self):
        """Close every group still open when a reset or the end of the run cuts the session.

        The merge may release a single well before the late limit passes it, so a group can
        close and send its records before the cut without being due. Such a group is optional:
        its records may leave before the cut, in order, or never.
        """
        counts = {kind: len(groups) for kind, groups in self.closed.items()}
        self.close_all()
        for kind, groups in self.closed.items():
            for group in groups[counts[kind]:]:
                group.optional = True

    def releasable(self, stream, until, now_cycle):
        """Return how many stored singles of ``stream`` the merge may have read by ``until``."""
        model = self.model
        floor = self.floor(until)
        n = self.build.n_streams
        latest = []
        for other in range(n):
            future = model.future_candidate(other, now_cycle + 1, until - 1)
            if future is not None:
                latest.append(future)
            elif self.candidates[other]:
                latest.append(self.candidates[other][-1])
            else:
                latest.append(BOTTOM)
        order = sorted(range(n), key=lambda s: latest[s])
        lowest, second = order[0], order[1] if n > 1 else order[0]

        # Find the first single in merge order that cannot have gone yet
        blocked = TOP
        for other, keys in enumerate(self.pending):
            head = self.pending_head[other]
            limit = latest[second] if other == lowest else latest[lowest]
            start = max(bisect.bisect_right(keys, (floor, NEVER, NEVER), head),
                        bisect.bisect_left(keys, limit, head))
            if start < len(keys) and keys[start] < blocked:
                blocked = keys[start]
        keys = self.pending[stream]
        head = self.pending_head[stream]
        return bisect.bisect_left(keys, blocked, head) - head


class Model:
    """Predicts what the block does from what its ports saw."""

    def __init__(self, build, predict=False):
        self.build = build
        self.predict = predict
        self.failures = []
        self.undecided = []
        self.notes = []

    # Reporting
    def fail(self, text):
        self.failures.append(text)

    def undecide(self, text):
        self.undecided.append(text)

    # Entry point
    def run(self, trace):
        self.trace = trace
        self.sink = trace.sink
        self.resets = trace.resets
        n = self.build.n_streams
        self.takes = trace.takes
        self.take_cycles = [[] for _ in range(n)]
        self.take_words = [[] for _ in range(n)]
        for cycle, stream, word in trace.takes:
            self.take_cycles[stream].append(cycle)
            self.take_words[stream].append(word)
        self.singles = []
        self.sessions = []
        self.records = {PROMPT: [], DELAYED: []}
        self.snapshots = []
        self.accesses = []
        self.trusted = []
        self.events = []
        self.seq = [0] * n
        self.rst = 0
        self.prepare_records()
        self.power_on()

        # Step through the cycles in which something happens
        take_index = 0
        sync_index = 0
        syncs = trace.syncs
        cycle = 0
        while True:
            candidates = [self.apb_due(), self.resets.next_start(cycle)]
            if take_index < len(self.takes):
                candidates.append(self.takes[take_index][0])
            if sync_index < len(syncs):
                candidates.append(syncs[sync_index])
            if any(self.buffers):
                candidates.append(cycle)
            cycle = max(cycle, min(candidates))
            if cycle > trace.end:
                break
            span = self.resets.span_at(cycle)
            if span is not None and cycle <= span[1]:
                self.reset(span)
                while take_index < len(self.takes) and self.takes[take_index][0] <= span[1] + 1:
                    self.fail(f"single taken at {self.takes[take_index][0]}, in reset or the "
                              "cycle after it")
                    take_index += 1
                while sync_index < len(syncs) and syncs[sync_index] <= span[1]:
                    sync_index += 1
                while trace.apb.peek() <= span[1] + 1:
                    access = trace.apb.pop()
                    self.fail(f"APB access completed at {access.cycle}, in reset or the cycle "
                              "after it")
                cycle = span[1] + 1
                continue
            self.step_records(cycle)
            self.writes = {}
            self.sync_taken = False

            if sync_index < len(syncs) and syncs[sync_index] == cycle:
                self.sync(cycle)
                sync_index += 1
            if self.apb_due() == cycle:
                access = trace.apb.pop()
                self.apb(cycle, access)
                trace.apb.done(access, self)
            takes = []
            while take_index < len(self.takes) and self.takes[take_index][0] == cycle:
                takes.append(self.takes[take_index])
                take_index += 1
            self.step_ports(cycle, takes)
            self.end_cycle(cycle)
            cycle += 1

        # Groups the bound may have closed by the end of the run
        session = self.session
        session.end = trace.end + 1
        session.finalize(min(session.floor(trace.end + 1) + 1, self.buffer_floor(session)))
        session.close_rest()
        self.finish()
        return self

    # Reset
    def power_on(self):
        n = self.build.n_streams
        self.regs = dict(RESETS)
        self.accept = [(1 << n) - 1] * n
        self.enable = 0
        self.sync_ignored = 0
        self.refused = 0
        self.snapshot = None
        self.buffers = [deque() for _ in range(n)]
        self.grant_next = 0
        self.last = [None] * n
        self.idle_from = 0
        self.first_entry = None
        self.session = Session(self, 0, 0, self.rst)
        self.sessions.append(self.session)

    def reset(self, span):
        start, end = span
        old = self.session
        old.end = start
        old.finalize(min(old.now(start) - old.late_limit, self.buffer_floor(old)))
        old.close_rest()
        for buffer in self.buffers:
            for single in buffer:
                single.fate_lo = single.fate_hi = NEVER
        self.rst += 1
        self.power_on()
        self.session.start = end + 1
        self.idle_from = end + 1

    # Ports, arbiter and checks
    def step_ports(self, cycle, takes):
        session = self.session
        n = self.build.n_streams
        granted = None
        if any(self.buffers):
            for offset in range(n):
                stream = (self.grant_next + offset) % n
                if self.buffers[stream]:
                    granted = stream
                    break
        counts = [len(buffer) for buffer in self.buffers]
        entering = []
        for _, stream, word in takes:
            single = Single(len(self.singles), cycle, stream, word, self.seq[stream], self.rst,
                            session)
            self.seq[stream] += 1
            self.singles.append(single)
            single.payload = Payload.of(word)
            self.event("TAKEN", -1, cycle, cycle)
            if not self.enable:
                self.drop(single, "disabled", cycle)
            elif counts[stream] >= 2:
                self.drop(single, "buffer", cycle)
            else:
                self.judge(single, cycle)
                entering.append(single)
        # Buffer the new singles before the check, so a bound it works out counts their times
        for single in entering:
            self.buffers[single.stream].append(single)
            if self.idle_from is not None and self.first_entry is None:
                self.first_entry = cycle
        if granted is not None:
            single = self.buffers[granted].popleft()
            self.grant_next = (granted + 1) % n
            self.check(single, cycle)

    def drop(self, single, verdict, cycle):
        single.verdict = verdict
        single.fate_lo = single.fate_hi = cycle
        self.event(DROPS[verdict], -1, cycle, cycle)
        self.event("DROPPED", single.stream, cycle, cycle)

    def judge(self, single, cycle):
        """Apply rules 1 to 5 at the take, which depend only on now(c) and the stream."""
        session = self.session
        word = single.word
        now = session.now(cycle)
        stamp = (word >> PKG["IN_TIME_LSB"]) & MASK20
        lag = signed(now - stamp, 20)
        single.u = now - lag
        if not (word >> PKG["IN_TIME_VALID"]) & 1:
            single.verdict = "no_time"
        elif lag > session.late_limit:
            single.verdict = "late"
        elif lag < -session.lead:
            single.verdict = "early"
        else:
            floor = now - session.late_limit - self.build.p_wait * session.tick
            last = self.last[single.stream]
            bound = floor if last is None or signed(floor - last, 40) > 0 else last
            if signed(single.u - bound, 40) < 0:
                single.verdict = "order"
            elif not session.e_low <= single.payload.energy <= session.e_high:
                single.verdict = "energy"
            else:
                single.verdict = None
                self.last[single.stream] = single.u
                session.candidates[single.stream].append(single.key)
                session.candidate_cycles[single.stream].append(cycle)

    def check(self, single, cycle):
        single.grant = cycle
        latest = single.cycle + self.build.p_wait
        single.fate_lo, single.fate_hi = cycle, latest
        if single.verdict is not None:
            self.event(DISCARDS[single.verdict], -1, cycle, latest)
            return
        session = single.session
        if session is not self.session:
            self.fail(f"single taken at {single.cycle} is still held when the configuration "
                      "changes")
            single.verdict = "lost"
            return
        stream = single.stream
        depth = self.build.stream_depth
        verdict = "stored"
        if session.pending_count(stream) >= depth:
            # The single under check is in neither a buffer nor the store, so the bound must
            # stop below its time
            session.finalize(min(self.finalize_limit(cycle), single.u))
            session.drop_certain(session.frontier(cycle))
            high = session.pending_count(stream)
            if high >= depth:
                low = high - session.releasable(stream, latest - 1, cycle)
                if low >= depth:
                    verdict = "region"
                else:
                    self.undecide(f"region of stream {stream} holds {low} to {high} singles when "
                                  f"the single taken at {single.cycle} is checked")
        single.verdict = verdict
        if verdict == "region":
            self.event("DROP_REGION", -1, cycle, latest)
            self.event("DROPPED", stream, cycle, latest)
        else:
            self.event("STORED", stream, cycle, latest)
            session.store(single)

    def buffer_floor(self, session):
        low = NEVER
        for buffer in self.buffers:
            for single in buffer:
                if single.verdict is None and single.session is session:
                    low = min(low, single.u)
        return low

    def finalize_limit(self, cycle):
        session = self.session
        return min(session.now(cycle + 1) - session.late_limit, self.buffer_floor(session))

    def future_candidate(self, stream, first, last):
        """Return the key of the latest single of ``stream`` taken in [first, last] that may pass
        rules 1 to 5, judged ahead with the present session, or None."""
        cycles = self.take_cycles[stream]
        index = bisect.bisect_left(cycles, first)
        session = self.session
        previous = self.last[stream]
        found = None
        while index < len(cycles) and cycles[index] <= last:
            cycle = cycles[index]
            word = self.take_words[stream][index]
            index += 1
            now = session.now(cycle)
            lag = signed(now - ((word >> PKG["IN_TIME_LSB"]) & MASK20), 20)
            time = now - lag
            if not (word >> PKG["IN_TIME_VALID"]) & 1 or lag > session.late_limit:
                continue
            if lag < -session.lead:
                continue
            floor = now - session.late_limit - self.build.p_wait * session.tick
            bound = floor if previous is None or signed(floor - previous, 40) > 0 else previous
            if signed(time - bound, 40) < 0:
                continue
            if not session.e_low <= Payload.of(word).energy <= session.e_high:
                continue
            previous = time
            found = (time, stream, NEVER)
        return found

    def bound_applies(self, c0, deadline, session):
        return (self.sink.high_throughout(c0, deadline) and not self.resets.any_in(c0, deadline)
                and deadline < session.end)

    # Observed records
    def prepare_records(self):
        """Find, for every record seen, the latest take of a single that it names."""
        self.seen = sorted(self.trace.records)
        self.seen_index = 0
        by_content = {}
        for cycle, stream, word in self.takes:
            stamp = (word >> PKG["IN_TIME_LSB"]) & MASK20
            by_content.setdefault((stream, stamp, Payload.of(word)), []).append(cycle)
        latest = []
        for cycle, word in self.seen:
            fields = record_fields(word)
            best = NEVER
            for module, payload in ((fields["module_a"], fields["a"]),
                                    (fields["module_b"], fields["b"])):
                cycles = by_content.get((module, fields["time"] & MASK20, payload), [])
                before = [take for take in cycles if take < cycle]
                if before:
                    best = max(before) if best == NEVER else max(best, max(before))
            latest.append(best)
        suffix = [NEVER] * (len(latest) + 1)
        for index in range(len(latest) - 1, -1, -1):
            suffix[index] = min(suffix[index + 1], latest[index])
        self.seen_cycles = [cycle for cycle, _ in self.seen]
        self.seen_suffix = suffix

    def step_records(self, cycle):
        """Count the singles of the records seen up to ``cycle`` as merged."""
        if self.predict:
            return
        session = self.session
        while self.seen_index < len(self.seen) and self.seen[self.seen_index][0] <= cycle:
            when, word = self.seen[self.seen_index]
            self.seen_index += 1
            key = self.record_key(word, session)
            if key is not None:
                session.add_certain(when, key)

    def record_key(self, word, session):
        """Return the later key of the two stored singles a record names, or None."""
        fields = record_fields(word)
        delay = session.delay if fields["kind"] else 0
        time, dt = fields["time"], fields["dt"]
        side_a = (fields["module_a"], fields["a"])
        side_b = (fields["module_b"], fields["b"])
        for first, first_time, second, second_time in (
                (side_a, time, side_b, time + dt + delay),
                (side_b, time, side_a, time - dt + delay)):
            found_first = session.index.get((first[0], first_time & MASK32, first[1]))
            found_second = session.index.get((second[0], second_time & MASK32, second[1]))
            if found_first and found_second:
                return max(min(s.key for s in found_first), min(s.key for s in found_second))
        return None

    # Idle
    def idle(self, cycle):
        """Return STATUS.IDLE at the start of ``cycle``: 1, 0 or None when not decided."""
        if self.idle_from is not None and self.idle_from <= cycle and (
                self.first_entry is None or self.first_entry >= cycle):
            return 1
        if any(self.buffers):
            return 0
        session = self.session
        last = session.last_stored
        if last is not None and session.floor(cycle - 1) <= last.u + session.delay:
            return 0
        if not self.predict:
            index = bisect.bisect_left(self.seen_cycles, cycle)
            if self.seen_suffix[index] < cycle:
                return 0
        return None

    def estimate(self, access):
        """Return the read data a prediction assumes, guessing IDLE where it is not decided."""
        value = access.expect if isinstance(access.expect, int) else 0
        if access.unknown & (1 << PKG["STATUS_IDLE"]):
            session = self.session
            session.finalize(self.finalize_limit(access.sampled - 1))
            quiet = (session.open is None and not session.fifo and not session.heap
                     and not any(self.buffers))
            if quiet and access.sampled - 1 >= session.estimate + 8:
                value |= 1 << PKG["STATUS_IDLE"]
                self.trust(access.sampled)
        return value

    def trust(self, cycle):
        """Take IDLE seen at ``cycle`` as fact: everything taken before it is done."""
        self.idle_from = cycle
        self.first_entry = None
        self.trusted.append(cycle)

        # Certify only the singles stored so far, because the session can go on after the poll
        # when ENABLE stays 1, and a later single must not inherit this cycle as its bound
        last = self.session.last_stored
        if last is not None:
            self.session.add_certain(cycle, last.key)

    # Sync
    def sync(self, cycle):
        if self.enable:
            self.writes["sync_ignored"] = True
            return
        idle = self.idle(cycle)
        if idle is None:
            self.undecide(f"sync at {cycle} meets a drain whose end is not known")
            self.writes["sync_ignored"] = True
        elif idle:
            self.sync_taken = True
            self.sync_value = ((self.regs["SYNC_HI"] << 32) | self.regs["SYNC_LO"]) & MASK40
        else:
            self.writes["sync_ignored"] = True

    # APB
    def apb_due(self):
        """Return the cycle at which the next access acts on the model.

        A write acts in its access cycle. A read returns the registers as they were at the
        start of the cycle before its access cycle, so it is handled in that cycle, before the
        cycle's sync, takes and checks. An access that completes in reset or in the cycle after
        it is left to the reset, which fails it."""
        apb = self.trace.apb
        cycle = apb.peek()
        if cycle < NEVER and apb.reading() and not self.resets.blocked(cycle):
            return cycle - 1
        return cycle

    def decode(self, addr):
        n = self.build.n_streams
        addr &= 0xFFC
        if addr in REGISTER_NAMES:
            return REGISTER_NAMES[addr], None
        for base, name in ((PKG["REG_CNT_STORED_BASE"], "STORED"),
                           (PKG["REG_CNT_DROPPED_BASE"], "DROPPED")):
            if base <= addr < base + 4 * n:
                return name, (addr - base) // 4
        base = PKG["REG_ACCEPT_BASE"]
        if base <= addr < base + 8 * n:
            return "ACCEPT", ((addr - base) // 8, (addr - base) % 8 // 4)
        return None, None

    def apb(self, cycle, access):
        """Handle an access at ``cycle``, its access cycle for a write and the cycle before it
        for a read."""
        name, index = self.decode(access.addr)
        access.sampled = cycle
        access.snapshot = self.snapshot
        self.accesses.append(access)
        if name is None:
            access.expect_err = 1
            access.expect = None if access.write else 0
            return
        access.expect_err = 0
        if access.write:
            self.write(cycle, access, name, index)
        else:
            access.expect = self.read(cycle, access, name, index)
            idle_bit = 1 << PKG["STATUS_IDLE"]
            if access.unknown and not self.predict:
                if access.poll and access.poll[2] and access.rdata & idle_bit:
                    self.trust(cycle)
                elif not access.poll:
                    self.undecide(f"STATUS read at {access.cycle} meets a drain whose end is not "
                                  "known")
            elif access.unknown and not access.poll:
                self.undecide(f"STATUS read at {access.cycle} meets a drain whose end is not "
                              "known")

    def read(self, cycle, access, name, index):
        if name == "ID":
            return PKG["ID_VALUE"]
        if name == "PARAM":
            return self.build.param_value()
        if name == "CTRL":
            return self.enable << PKG["CTRL_ENABLE"]
        if name == "STATUS":
            value = (self.enable << PKG["STATUS_ENABLED"]) | (self.sync_ignored
                                                             << PKG["STATUS_SYNC_IGNORED"])
            value |= self.refused
            idle = self.idle(cycle)
            if idle is None:
                access.unknown = 1 << PKG["STATUS_IDLE"]
            else:
                value |= idle << PKG["STATUS_IDLE"]
            return value
        if name in CONFIG:
            return self.regs[name]
        if name == "ACCEPT":
            row, high = index
            return (self.accept[row] >> (32 * high)) & MASK32
        if name.startswith("SNAP_NOW"):
            now = self.snapshot[2] if self.snapshot else 0
            return now & MASK32 if name == "SNAP_NOW_LO" else now >> 32
        # Counters and snapshot values are worked out once the run is known
        return ("counter", name, index, self.snapshot)

    def write(self, cycle, access, name, index):
        data = access.data
        strb = access.strb
        bytes_mask = sum(0xFF << (8 * byte) for byte in range(4) if (strb >> byte) & 1)
        if name == "CTRL":
            if not strb & 1:
                return
            enable = (data >> PKG["CTRL_ENABLE"]) & 1
            snapshot = (data >> PKG["CTRL_SNAPSHOT"]) & 1
            if enable and not self.enable:
                failing = self.failing_rules()
                if failing:
                    access.expect_err = 1
                    self.writes["refused"] = sum(1 << STATUS_BITS[rule] for rule in failing)
                    return
                self.writes["refused"] = None
            self.writes["enable"] = enable
            if snapshot:
                self.take_snapshot(cycle)
            return
        if name == "STATUS":
            if strb & 1 and (data >> PKG["STATUS_SYNC_IGNORED"]) & 1:
                self.writes["clear_sync"] = True
            return
        if name in CONFIG or name == "ACCEPT":
            idle = self.idle(cycle)
            if self.enable or idle == 0:
                access.expect_err = 1
                return
            if idle is None:
                self.undecide(f"write of {name} at {cycle} meets a drain whose end is not known")
                access.expect_err = None
                return
            if name == "ACCEPT":
                row, high = index
                shift = 32 * high
                mask = (bytes_mask << shift) & ((1 << self.build.n_streams) - 1)
                value = (self.writes.get(("ACCEPT", row), self.accept[row]) & ~mask) | (
                    (data << shift) & mask)
                self.writes[("ACCEPT", row)] = value
            else:
                width_mask = (1 << WIDTHS[name]) - 1
                value = (self.regs[name] & ~bytes_mask) | (data & bytes_mask)
                self.writes[name] = value & width_mask
            self.writes["session"] = True
            if name in RELOADING:
                self.writes["reload"] = True
        # Read-only registers ignore writes

    def failing_rules(self):
        regs = self.regs
        window, delay = regs["WINDOW"], regs["DELAY"]
        failing = []
        if not delay > window:
            failing.append("DELAY")
        if not delay + window + 1 <= (self.build.opener_depth - 1) * (window + 1):
            failing.append("OPENER")
        if not regs["LATE_LIMIT"] + regs["LEAD"] < (1 << 19):
            failing.append("LIMITS")
        if not regs["TICK"] > 0:
            failing.append("TICK")
        if regs["POLICY"] not in (KILL, ALL_PAIRS, HIGHEST):
            failing.append("POLICY")
        return failing

    def take_snapshot(self, cycle):
        session = self.session
        self.snapshot = (cycle, self.rst, session.now(cycle) & MASK40)
        self.snapshots.append(self.snapshot)

    def end_cycle(self, cycle):
        writes = self.writes
        if "refused" in writes:
            if writes["refused"] is None:
                self.refused = 0
            else:
                self.refused |= writes["refused"]
        if writes.get("sync_ignored"):
            self.sync_ignored = 1
        elif writes.get("clear_sync"):
            self.sync_ignored = 0
        if "enable" in writes:
            self.enable = writes["enable"]
        for key, value in writes.items():
            if key in CONFIG:
                self.regs[key] = value
            elif isinstance(key, tuple):
                self.accept[key[1]] = value
        if writes.get("session") or self.sync_taken:
            old = self.session
            old.end = cycle + 1
            now0 = old.now(cycle + 1)
            old.close_all()
            if self.sync_taken:
                now0 = self.sync_value
            self.session = Session(self, cycle + 1, now0, self.rst)
            self.sessions.append(self.session)
            if writes.get("reload") or self.sync_taken:
                self.last = [None] * self.build.n_streams

    # Windows of the internal events the ports cannot show
    def merge_windows(self, session):
        """Bound the cycle in which each stored single leaves the merge."""
        singles = session.stored
        if not singles:
            return
        n = self.build.n_streams
        times = np.array([s.u for s in singles], dtype=np.int64)
        streams = np.array([s.stream for s in singles], dtype=np.int64)
        grants = np.array([s.grant for s in singles], dtype=np.int64)
        seqs = np.array([s.seq for s in singles], dtype=np.int64)

        # Earliest read, once every other stream holds a later single or its floor has passed
        ready = np.zeros(len(singles), dtype=np.int64)
        for other in range(n):
            keys = session.candidates[other]
            cycles = np.array(session.candidate_cycles[other] + [NEVER - 1], dtype=np.int64)
            later_times = np.array([key[0] for key in keys], dtype=np.int64)
            left = np.searchsorted(later_times, times, side="left")
            right = np.searchsorted(later_times, times, side="right")
            first = np.where(other > streams, left, right)
            after = cycles[first] + 1
            after = np.where(streams == other, 0, after)
            ready = np.maximum(ready, after)
        offset = times + session.late_limit + self.build.p_wait * session.tick - session.now0
        floor_cycle = session.start + np.maximum(0, -(-offset // max(1, session.tick)))
        low = np.maximum(grants, np.minimum(ready, floor_cycle))

        # A single never leaves before one earlier in merge order
        order = np.lexsort((seqs, streams, times))
        low[order] = np.maximum.accumulate(low[order])

        # Latest read, at the first certainty that covers the single
        events = sorted(session.certain)
        running = []
        best = BOTTOM
        for _, key in events:
            best = max(best, key)
            running.append(best)
        for single, earliest in zip(singles, low.tolist()):
            single.merge_lo = int(earliest)
            position = bisect.bisect_left(running, single.key)
            latest = events[position][0] if position < len(running) else NEVER
            single.merge_hi = self.trusted_limit(single.cycle, latest)
            single.fate_lo, single.fate_hi = single.merge_lo, single.merge_hi

    def trusted_limit(self, cycle, latest):
        index = bisect.bisect_right(self.trusted, cycle)
        if index < len(self.trusted):
            latest = min(latest, self.trusted[index] - 1)
        return latest

    def close_earliest(self, session, value):
        """Return the first cycle in which the closing bound can pass ``value``."""
        ready = 0
        for other in range(self.build.n_streams):
            keys = session.candidates[other]
            position = bisect.bisect_right(keys, (value, NEVER, NEVER))
            if position < len(keys):
                ready = max(ready, session.candidate_cycles[other][position] + 1)
            else:
                ready = NEVER
                break
        return min(ready, session.first_floor_at_least(value + 1))

    def group_windows(self, session):
        for kind in (PROMPT, DELAYED):
            groups = session.closed[kind]
            later_seen = NEVER
            for group in reversed(groups):
                first_seen = min([r.seen for r in group.records if r.seen is not None],
                                 default=NEVER)
                after = group.after
                low = group.last.merge_lo + 1
                bound = self.close_earliest(session, group.close)
                if after is not None:
                    bound = min(bound, after.merge_lo)
                group.close_lo = max(low, bound)
                high = min(first_seen, later_seen)
                if after is not None:
                    high = min(high, after.merge_hi)
                if kind == PROMPT and group.general is not None:
                    high = min(high, group.general)
                latest_take = max(s.cycle for s in group.members + [group.opener])
                group.close_hi = self.trusted_limit(latest_take, high)
                group.refused_hi = self.trusted_limit(latest_take, later_seen)

                # A delayed group may be counted some cycles after its close, exactly only at IDLE
                group.count_hi = group.close_hi
                if kind == DELAYED:
                    group.count_hi = self.trusted_limit(latest_take, NEVER)
                later_seen = min(later_seen, first_seen)

                # Members are merged before their group closes
                if group.close_hi < NEVER:
                    for member in group.members + [group.opener]:
                        if member.merge_hi > group.close_hi - 1:
                            member.merge_hi = max(member.merge_lo, group.close_hi - 1)
                            member.fate_hi = member.merge_hi

    def general_bounds(self, session):
        """Bound every group with the general latency bound and certify its merges.

        The work from C0 on is counted from the records seen and from the windows of the merges,
        closes and lookups. Each round certifies merges that shrink the next round's counts.
        """
        fixed = self.build.lat_fixed
        for step in range(GENERAL_ROUNDS):
            items = [(s.merge_lo, s.merge_hi, 1) for s in session.stored]
            for kind in (PROMPT, DELAYED):
                for group in session.closed[kind]:
                    items += [(r.seen, r.seen, 2) for r in group.records if r.seen is not None]
                    if group.refused:
                        items.append((group.close_lo, group.refused_hi, 2 * group.refused))
                    if kind == DELAYED:
                        items.append((group.close_lo, group.close_hi, 1))
            work = Work(items)
            if step == 0:
                session.work = work
            added = 0
            for group in session.groups:
                latest = work.latest(group.c0, fixed)
                if not self.bound_applies(group.c0, latest, session):
                    continue
                group.latest = latest
                if group.general is not None and group.general <= latest:
                    continue
                group.general = latest
                if group.kind == PROMPT or group.records:
                    session.add_certain(latest, group.last.key)
                    added += 1
            if not added:
                break
            self.merge_windows(session)
            self.group_windows(session)

    def check_early(self, session):
        """Fail a record seen before its group can have closed.

        A group closes no earlier than the merge of its last member and no earlier than the
        merge of the single after its window or the first cycle in which every stream can hold a
        later single or a floor above the window. The merge may release a single long before the
        late limit passes it, so C0 is no limit here.
        """
        if self.predict:
            return
        for kind in (PROMPT, DELAYED):
            label = "delayed" if kind else "prompt"
            for group in session.closed[kind]:
                bound = self.close_earliest(session, group.close)
                if group.after is not None:
                    bound = min(bound, group.after.merge_lo)
                earliest = max(group.last.merge_lo, bound)
                for record in group.records:
                    if record.seen is None:
                        continue
                    self.early_checked += 1
                    margin = record.seen - earliest
                    if self.early_margin is None or margin < self.early_margin:
                        self.early_margin = margin
                    if record.seen < earliest:
                        self.fail(f"{label} record {record.number} of the group at "
                                  f"{group.opener.time40} left at {record.seen}, before its "
                                  f"group can close at {earliest}")

    def group_events(self, session):
        rst = session.rst
        for single in session.stored:
            self.event("MERGED", -1, single.merge_lo, single.merge_hi, rst)
        for group in session.groups:
            low, high = group.close_lo, group.close_hi
            if group.kind == PROMPT:
                names = ("LONE", "PAIRS", "MULTIPLES", "OVERFLOW", "REFUSED", "PROMPT_RECORDS")
                self.event("MEMBERS", -1, low, high, rst, group.size)
                kept = self.build.max_group
            else:
                names = ("DELAYED_LONE", "DELAYED_PAIRS", "DELAYED_MULTIPLES", "DELAYED_OVERFLOW",
                         "DELAYED_REFUSED", "DELAYED_RECORDS")
                kept = self.build.max_group - 1
            self.event(names[min(group.size, 3) - 1], -1, low, group.count_hi, rst)
            for member in group.members[kept:]:
                self.event(names[3], -1, member.merge_lo, group.count_hi, rst)
            if group.refused:
                self.event(names[4], -1, low, group.refused_hi, rst, group.refused)
            for record in group.records:
                if record.seen is not None:
                    latest = record.seen
                else:
                    latest = self.record_bound(record)
                self.event(names[5], -1, low, self.trusted_limit(group.opener.cycle, latest), rst)

    # Counters
    def event(self, name, stream, low, high, rst=None, count=1):
        self.events.append((name, stream, low, high, self.rst if rst is None else rst, count))

    def build_counters(self):
        table = {}
        for name, stream, low, high, rst, count in self.events:
            table.setdefault((name, stream), []).append((low, high, rst, count))
        self.counter_table = {}
        for key, rows in table.items():
            array = np.array(rows, dtype=np.int64).reshape(-1, 4)
            self.counter_table[key] = array

    def counter_range(self, name, stream, snapshot):
        """Return (low, high): the values the specification allows in ``snapshot``."""
        if snapshot is None:
            return 0, 0
        cycle, rst, _ = snapshot
        if name == "HELD":
            return self.held_range(cycle, rst)
        if name == "OPEN_MEMBERS":
            return self.open_range(cycle, rst)
        array = self.counter_table.get((name, stream))
        if array is None:
            return 0, 0
        mine = array[array[:, 2] == rst]
        low = int(mine[mine[:, 1] <= cycle - 1, 3].sum())
        high = int(mine[mine[:, 0] <= cycle - 1, 3].sum())
        return low & MASK32, high & MASK32

    def held_range(self, cycle, rst):
        low = high = 0
        for single in self.singles:
            if single.rst != rst or single.cycle > cycle - 1:
                continue
            if single.verdict in ("disabled", "buffer"):
                continue
            fate_lo = NEVER if single.fate_lo is None else single.fate_lo
            fate_hi = NEVER if single.fate_hi is None else single.fate_hi
            low += fate_lo >= cycle
            high += fate_hi >= cycle
        return low, high

    def open_range(self, cycle, rst):
        low = high = 0
        for session in self.sessions:
            if session.rst != rst:
                continue
            grouped = set()
            for group in session.closed[PROMPT]:
                grouped.update(id(s) for s in group.members)
                if group.close_lo >= cycle:
                    low += sum(s.merge_hi <= cycle - 1 for s in group.members)
                if group.close_hi >= cycle:
                    high += sum(s.merge_lo <= cycle - 1 for s in group.members)
            for single in session.stored:
                if id(single) not in grouped:
                    low += single.merge_hi <= cycle - 1
                    high += single.merge_lo <= cycle - 1
        return low, high

    # Results
    def finish(self):
        self.trusted.sort()
        self.early_checked = 0
        self.early_margin = None
        for session in self.sessions:
            self.merge_windows(session)
        self.match_records()
        for session in self.sessions:
            self.group_windows(session)
            if not self.predict:
                self.general_bounds(session)
            self.check_early(session)
            self.group_events(session)
        self.judge_records()
        self.build_counters()
        self.check_accesses()
        self.check_snapshots()

    def predicted_records(self, kind):
        return [record for session in self.sessions for group in session.closed[kind]
                for record in group.records]

    def match_records(self):
        self.mismatches = 0
        self.matched = 0
        self.worst_margin = None
        self.checked_bounds = 0
        self.backlogged = 0
        self.backlog_margin = None
        self.past_bound = []
        self.unseen = []
        for kind in (PROMPT, DELAYED):
            predicted = self.predicted_records(kind)
            self.records[kind] = predicted
            if self.predict:
                continue
            seen = [(h, w) for h, w in self.seen if record_fields(w)["kind"] == kind]
            epochs = sorted({r.group.session.rst for r in predicted}
                            | {self.resets.epoch(h) for h, _ in seen})
            for epoch in epochs:
                mine = [r for r in predicted if r.group.session.rst == epoch]
                observed = [(h, w) for h, w in seen if self.resets.epoch(h) == epoch]
                self.match_epoch(kind, epoch, mine, observed)

    def judge_records(self):
        """Judge the records past the bound read from the ports and the records never seen.

        The bound read from the ports holds where the sink has been ready since reset and the
        merge keeps pace with the input. A record of any other group may miss it, and then only
        the general bound applies.
        """
        for label, number, record in self.past_bound:
            group = record.group
            margin = record.deadline - record.seen
            span = self.resets.span_at(group.c0)
            ready = self.sink.high_throughout(0 if span is None else span[1] + 1, group.c0)
            if ready and group.paced:
                general = None
            else:
                general = self.backlog_bound(record)
                if record.seen <= general:
                    self.backlogged += 1
                    if self.backlog_margin is None or general - record.seen < self.backlog_margin:
                        self.backlog_margin = general - record.seen
                    continue
            self.checked_bounds += 1
            if self.worst_margin is None or margin < self.worst_margin:
                self.worst_margin = margin
            text = (f"{label} record {number} left at {record.seen}, {-margin} cycles past the "
                    f"latency bound {record.deadline} read from the ports")
            if general is None:
                self.fail(text + ", with the sink ready since reset and the merge keeping pace")
            else:
                self.fail(text + f" and past {general}, the bound with the work from C0 on "
                          "counted")
        for label, record, end, last_epoch in self.unseen:
            bound = self.record_bound(record)
            if bound < end:
                self.fail(f"{label} record {record.number} of the group at "
                          f"{record.group.opener.time40} is missing: "
                          f"{describe_record(record.word)}, bound {bound}")
            elif record.group.optional:
                continue
            elif last_epoch:
                self.undecide(f"{label} record of the group at {record.group.opener.time40} is "
                              "still due when the run ends")

    def match_epoch(self, kind, epoch, predicted, observed):
        label = "delayed" if kind else "prompt"
        for number, (cycle, word) in enumerate(observed):
            if self.resets.blocked(cycle):
                self.fail(f"{label} record at {cycle} left in reset or the cycle after it")
            if not self.sink.at(cycle):
                self.fail(f"{label} record at {cycle} left with m_axis_tready low")
            if number >= len(predicted):
                self.fail(f"{label} record {number} at {cycle} is not predicted: "
                          f"{describe_record(word)}")
                continue
            record = predicted[number]
            record.seen = cycle
            if word != record.word:
                self.mismatches += 1
                if self.mismatches <= 5:
                    self.fail(f"{label} record {number} at {cycle}: expected "
                              f"{describe_record(record.word)} ({record.word:064x}), seen "
                              f"{describe_record(word)} ({word:064x})")
                continue
            self.matched += 1
            if record.applicable:
                margin = record.deadline - cycle
                if margin >= 0:
                    self.checked_bounds += 1
                    if self.worst_margin is None or margin < self.worst_margin:
                        self.worst_margin = margin
                    continue

                # Judged once the general bound is known
                self.past_bound.append((label, number, record))
        starts = self.resets.starts
        end = min(starts[epoch] if epoch < len(starts) else NEVER, self.trace.end + 1)
        if self.mismatches > 5:
            self.notes.append(f"{self.mismatches} {label} records differ in all")
        last_epoch = epoch == self.resets.epoch(self.trace.end)
        for record in predicted[len(observed):]:
            self.unseen.append((label, record, end, last_epoch))

    def record_bound(self, record):
        """Return the cycle by which a record must have left, or NEVER."""
        group = record.group
        bound = NEVER
        if record.applicable and (group.paced or self.predict):
            bound = record.deadline
        if group.latest is not None:
            bound = min(bound, group.latest)
        return bound

    def backlog_bound(self, record):
        """Return the general latency bound of a record seen, with S, Q and O the most merges,
        other records, refused lookups and delayed closes that can fall in the cycles from C0
        until it left."""
        group = record.group
        work = group.session.work
        return group.c0 + self.build.lat_fixed + work.between(group.c0, record.seen) - 2

    def check_accesses(self):
        self.exact = 0
        self.bounded = 0
        for access in self.accesses:
            if access.expect_err is None:
                continue
            if isinstance(access.expect, tuple):
                _, name, stream, snapshot = access.expect
                short = name
                for prefix in ("CNT_", "SNAP_"):
                    if name.startswith(prefix):
                        short = name[len(prefix):]
                access.range = self.counter_range(short, -1 if stream is None else stream,
                                                  snapshot)
            if self.predict:
                continue
            where = f"{'write' if access.write else 'read'} of {access.addr:03x} at {access.cycle}"
            if access.pslverr != access.expect_err:
                self.fail(f"{where}: pslverr {access.pslverr}, expected {access.expect_err}")
            if access.write:
                continue
            if isinstance(access.expect, tuple):
                low, high = access.range
                if low == high:
                    self.exact += 1
                else:
                    self.bounded += 1
                if not low <= access.rdata <= high:
                    wanted = str(low) if low == high else f"{low} to {high}"
                    self.fail(f"{where}: {access.rdata}, expected {wanted}")
                continue
            expect = 0 if access.expect is None else access.expect
            self.exact += 1
            if (access.rdata ^ expect) & ~access.unknown & MASK32:
                if access.poll and not access.poll[2]:
                    self.fail(f"{where}: poll read {access.rdata:08x}, expected {expect:08x}")
                else:
                    self.fail(f"{where}: {access.rdata:08x}, expected {expect:08x}")

    def check_snapshots(self):
        self.identities = 0
        if self.predict:
            return
        seen = {}
        for access in self.accesses:
            if access.write or not isinstance(access.expect, tuple):
                continue
            _, name, stream, snapshot = access.expect
            if snapshot is None:
                continue
            values = seen.setdefault(snapshot, {})
            values[(name, stream)] = access.rdata
        n = self.build.n_streams
        for snapshot, values in seen.items():
            def get(name, stream=None):
                return values.get((name, stream))
            cycle = snapshot[0]
            taken = ["CNT_" + name for name in COUNTERS[1:10]] + ["SNAP_HELD"]
            if get("CNT_TAKEN") is not None and all(get(name) is not None for name in taken):
                self.identities += 1
                if get("CNT_TAKEN") != sum(get(name) for name in taken) & MASK32:
                    self.fail(f"snapshot at {cycle}: CNT_TAKEN is not the sum of its parts")
            if all(get(name) is not None for name in ("CNT_MERGED", "CNT_MEMBERS",
                                                      "SNAP_OPEN_MEMBERS")):
                self.identities += 1
                if get("CNT_MERGED") != (get("CNT_MEMBERS") + get("SNAP_OPEN_MEMBERS")) & MASK32:
                    self.fail(f"snapshot at {cycle}: CNT_MERGED differs from CNT_MEMBERS plus "
                              "SNAP_OPEN_MEMBERS")
            drops = [get("CNT_DROP_BUFFER"), get("CNT_DROP_REGION"), get("CNT_DROP_DISABLED")]
            dropped = [get("DROPPED", s) for s in range(n)]
            if None not in drops and None not in dropped:
                self.identities += 1
                if sum(dropped) & MASK32 != sum(drops) & MASK32:
                    self.fail(f"snapshot at {cycle}: CNT_DROPPED does not sum to the drops")
            stored = [get("STORED", s) for s in range(n)]
            merged, held = get("CNT_MERGED"), get("SNAP_HELD")
            if None not in stored and merged is not None and held is not None:
                self.identities += 1
                if not 0 <= sum(stored) - merged <= held:
                    self.fail(f"snapshot at {cycle}: CNT_STORED sums to {sum(stored)} with "
                              f"{merged} merged and {held} held")

    # Summaries
    def verdicts(self):
        counts = {}
        for single in self.singles:
            counts[single.verdict] = counts.get(single.verdict, 0) + 1
        return counts

    def group_counts(self):
        counts = {}
        for session in self.sessions:
            for group in session.groups:
                name = ("prompt" if group.kind == PROMPT else "delayed") + " " + (
                    ["lone", "pairs", "multiples"][min(group.size, 3) - 1])
                counts[name] = counts.get(name, 0) + 1
        return counts

    def final_counters(self):
        """Return the counter ranges of the last snapshot, by register name."""
        if not self.snapshots:
            return {}
        snapshot = self.snapshots[-1]
        values = {}
        for name in COUNTERS:
            values["CNT_" + name] = self.counter_range(name, -1, snapshot)
        values["SNAP_HELD"] = self.held_range(snapshot[0], snapshot[1])
        values["SNAP_OPEN_MEMBERS"] = self.open_range(snapshot[0], snapshot[1])
        return values
