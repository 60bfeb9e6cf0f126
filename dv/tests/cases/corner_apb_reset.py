"""APB accesses queued inside a reset and next to it."""

from thy_model import AUTO, PKG, REG

SEED = 179
SPACING = 300
KCODE = 3
ENABLE = 1 << PKG["CTRL_ENABLE"]
APPLY = 1 << PKG["CTRL_APPLY"]
SNAPSHOT = 1 << PKG["CTRL_SNAPSHOT"]


class Plan:
    """Frames and accesses of the case, with the cycles the reset rules give for them."""

    def __init__(self, test):
        self.test = test
        self.params = test.params
        side = test.geometry.side
        box = (0.25 * side, 0.75 * side, 0.25 * side, 0.75 * side)
        self.frames = iter(test.light_frames(40, p_compton=0.0, xy_box=box))
        self.beat_free = 0
        self.accesses = []
        self.edges = []

    def offer(self, cycle, beats):
        cycle = max(cycle, self.beat_free)
        first = None
        for tdata, tuser, tlast in beats:
            command = self.test.add(cycle, "BEAT", tdata, tuser, int(tlast))
            first = first or command
            cycle += 1
        self.beat_free = cycle
        return first

    def traffic(self, cycle, count):
        for _ in range(count):
            cycle = self.offer(cycle, next(self.frames).beats()).cycle + SPACING
        return cycle

    def access(self, name, cycle, kind, register, data, landing):
        """Queue an access and keep the cycle its access phase must land in."""
        self.test.add(cycle, kind, REG[register], data)
        planned = self.test._apb_cycle(cycle)
        self.accesses.append((name, self.test.commands[-1], planned, landing))
        return planned

    def enable_edge(self, name, access):
        """Offer a one-beat frame in the cycle before an APPLY reaches first beats, then a frame."""
        tdata, tuser, _ = next(self.frames).beats()[0]
        self.beat_free = max(self.beat_free, access + 1)
        disabled = self.offer(access + 1, [(tdata, tuser, 1)])
        enabled = self.offer(access + 2, next(self.frames).beats())
        self.edges.append((name, disabled, enabled))


def inside_first(plan, start):
    """Configure from the first reset cycle, the writes wait for the release."""
    test = plan.test
    cycle = plan.traffic(start, 2)
    reset, length = cycle, 4
    test.reset(reset, length)
    release = reset + length
    plan.access("k in the first reset cycle", reset, "APBW", "CFG_K", KCODE, release + 2)
    access = plan.access("apply behind it", reset, "APBW", "CTRL", ENABLE | APPLY, release + 4)
    plan.enable_edge("first reset cycle", access)
    return plan.traffic(access + SPACING, 2)


def inside_last(plan, start):
    """Read and enable from the last reset cycle."""
    test = plan.test
    cycle = plan.traffic(start, 1)
    reset, length = cycle, 3
    test.reset(reset, length)
    release = reset + length
    plan.access("status in the last reset cycle", release - 1, "APBR", "STATUS", AUTO, release + 2)
    access = plan.access("apply behind it", release - 1, "APBW", "CTRL", ENABLE | APPLY,
                         release + 4)
    plan.enable_edge("last reset cycle", access)
    return plan.traffic(access + SPACING, 1)


def first_after(plan, start):
    """Enable from the first cycle after a reset, which needs no wait."""
    test = plan.test
    reset, length = start, 2
    test.reset(reset, length)
    release = reset + length
    access = plan.access("apply in the first cycle after", release, "APBW", "CTRL",
                         ENABLE | APPLY, release + 1)
    plan.enable_edge("first cycle after", access)
    return plan.traffic(access + SPACING, 1)


def cut_access(plan, start):
    """Queue two writes so that the access phase of the second meets the reset."""
    test = plan.test
    reset, length = start + 10, 2
    release = reset + length
    plan.access("write before the reset", reset - 3, "APBW", "CFG_K", 1, reset - 2)
    test.reset(reset, length)
    access = plan.access("write cut in its access", reset - 3, "APBW", "CTRL", ENABLE | APPLY,
                         release + 2)
    plan.enable_edge("cut access", access)
    return plan.traffic(access + SPACING, 1)


def two_resets(plan, start):
    """Queue a write in a reset whose retry meets a second reset."""
    test = plan.test
    first, second = start, start + 3
    test.reset(first, 2)
    test.reset(second, 2)
    access = plan.access("write across two resets", first, "APBW", "CTRL", ENABLE | APPLY,
                         second + 2 + 2)
    plan.enable_edge("two resets", access)
    cycle = plan.traffic(access + SPACING, 2)
    access = plan.access("snapshot", cycle, "APBW", "CTRL", ENABLE | SNAPSHOT, None)
    for name in ("CNT_ACCEPTED", "CNT_OUTPUT", "CNT_DROP_DISABLED", "CNT_ERR_ORDER"):
        access = plan.access(name, access, "APBR", name, AUTO, None)
    return access + 20


SEGMENTS = (inside_first, inside_last, first_after, cut_access, two_resets)


def build(test):
    plan = Plan(test)
    test.plan = plan
    test.sink(0, 1)
    cycle = 20
    for segment in SEGMENTS:
        cycle = segment(plan, cycle) + 40
    test.end(cycle + 200)


def check(test, run):
    plan = test.plan
    by_first = {frame.first: frame for frame in run.frames}

    # Every access lands where the reset rules put it, and the model agrees
    for name, command, planned, landing in plan.accesses:
        if landing is not None and not planned == command.done == landing:
            raise AssertionError(f"{name}: planned for cycle {planned}, model gives "
                                 f"{command.done}, expected {landing}")

    # The enable reaches the second cycle after its access and no earlier
    for name, disabled, enabled in plan.edges:
        outcomes = (by_first[disabled.done].outcome, by_first[enabled.done].outcome)
        if outcomes != ("dropped disabled", "output"):
            raise AssertionError(f"{name}: frames around the APPLY were {outcomes}")
    inside = sum(1 for name, command, _, _ in plan.accesses
                 if any(start <= command.cycle < start + length for start, length in test.resets))
    test.note(f"{len(test.resets)} resets, {inside} accesses queued inside them, "
              f"{len(plan.edges)} enable edges")
