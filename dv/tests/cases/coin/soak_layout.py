"""Random soak at the layout size."""

import numpy as np

import source

SEED = 44
SEGMENTS = 40
MASK40 = (1 << 40) - 1
HALF = 1 << 19
# Source kind that marks a placed single, apart from the four of the source model
PLACED = 9
EVENTS = ("prompt", "delayed", "inside", "outside")


def random_config(test, policy):
    """Draw a legal configuration with the given policy."""
    rng = test.rng
    tick = int(rng.choice([64, 100, 128, 200, 255]))
    lead = int(rng.integers(1000, 40000))

    # Keep the late limit a little above the longest delivery lag, so the regions stay decided
    cycles = int(rng.integers(700, min(1900, (HALF - lead - 1) // (tick * 1.08))))
    window = int(rng.integers(20, 1200))
    delay = int(rng.integers(window + 1, min(test.build.largest_delay(window), 30000) + 1))
    config = {"TICK": tick, "LEAD": lead, "LATE_LIMIT": int(tick * cycles * 1.08),
              "WINDOW": window, "DELAY": delay, "POLICY": policy}
    if rng.uniform() < 0.5:
        config["E_LOW"] = int(rng.integers(3000, 5000))
        config["E_HIGH"] = int(rng.integers(10500, 12000))
    else:
        config["E_LOW"] = 0
        config["E_HIGH"] = 0xFFFFF
    return config


def event_singles(test, kind, size):
    """Return (offset, module, energy) of one placed event, the opener at offset 0."""
    rng = test.rng
    n = test.build.n_streams
    window, delay = test.regs["WINDOW"], test.regs["DELAY"]
    group = test.build.max_group

    # Spread the members over the modules, so no module is too busy to deliver them
    order = [int(m) for m in rng.permutation(n)] * (group + 3)
    modules = iter(order)

    def module():
        return next(modules)

    # Repeat the highest energy half the time, for a tie under HIGHEST
    def energies(count):
        values = [int(value) for value in rng.integers(6000, 10000, count)]
        if count > 2 and rng.uniform() < 0.5:
            values[-1] = max(values)
        return values

    # Send a prompt multiple, up to two past MAX_GROUP
    if kind == "prompt":
        count = size if size else int(rng.integers(3, group + 3))
        offsets = [0] + sorted(int(value) for value in rng.integers(0, window + 1, count - 1))
        return [(offset, module(), energy) for offset, energy in zip(offsets, energies(count))]

    # Send an opener with up to MAX_GROUP + 1 members in its delayed window
    if kind == "delayed":
        count = size if size else int(rng.integers(1, group + 2))
        offsets = sorted(delay + int(value) for value in rng.integers(0, window + 1, count))
        singles = [(0, module(), int(rng.integers(6000, 10000)))]
        return singles + [(offset, module(), energy)
                          for offset, energy in zip(offsets, energies(count))]

    # Send the window ends, inside or one LSB outside
    if kind == "inside":
        offsets = [0, window, delay, delay + window]
    else:
        offsets = [0, window + 1, delay - 1, delay + window + 1]
    return [(offset, module(), energy) for offset, energy in zip(offsets, energies(4))]


def place_events(test, length):
    """Return the placed singles of a segment, each event in a slot of its own."""
    rng = test.rng
    window, delay = test.regs["WINDOW"], test.regs["DELAY"]
    span = length * test.regs["TICK"]

    # Leave a region of few singles time to drain between events
    cycles = 400 if test.build.stream_depth >= 32 else 1200
    slot = max(delay + 4 * window + 200, cycles * test.regs["TICK"])
    count = min(8, span // slot - 1)
    group = test.build.max_group
    sizes = {"prompt": [group, group + 1, group + 2], "delayed": [group - 1, group, group + 1]}
    placed = []
    guards = []
    first = int(rng.integers(0, len(EVENTS)))
    for number in range(count):
        kind = EVENTS[(first + number) % len(EVENTS)]
        size = 0
        if kind in sizes and rng.uniform() < 0.6:
            size = sizes[kind][int(rng.integers(0, 3))]
        start = (number + 1) * slot + int(rng.integers(0, window + 1))
        guards.append((start - window - 2, start + delay + 2 * window + 2))
        placed += [(start + offset, module, energy)
                   for offset, module, energy in event_singles(test, kind, size)]
    return placed, guards


def merged_singles(test, ring, cycles):
    """Return source singles of ``cycles`` cycles with the placed events mixed in."""
    rng = test.rng
    singles = source.simulate(ring, rng, cycles * source.CYCLE_PS)
    placed, guards = place_events(test, cycles)

    # Clear the source singles around every event, so each opener opens its own group
    keep = np.ones(len(singles), dtype=bool)
    for low, high in guards:
        keep &= (singles.time < low) | (singles.time > high)
    singles = singles.take(np.flatnonzero(keep))
    count = len(placed)
    extra = source.Singles(
        time=np.array([p[0] for p in placed], dtype=np.int64),
        module=np.array([p[1] for p in placed], dtype=np.int64),
        energy=np.array([p[2] for p in placed], dtype=np.int64),
        pos_x=rng.integers(0, 13108, count), pos_y=rng.integers(0, 13108, count),
        doi=rng.integers(0, 4, count), kind=np.full(count, PLACED, dtype=np.int64),
        event=np.full(count, -1, dtype=np.int64))
    names = ("time", "module", "energy", "pos_x", "pos_y", "doi", "kind", "event")
    joined = source.Singles(*(np.concatenate([getattr(singles, name), getattr(extra, name)])
                              for name in names))
    return joined.take(np.argsort(joined.time, kind="stable"))


def traffic(test, start, cycles, stop=None):
    """Send source traffic with events and errors up to ``stop``, return the last offer."""
    rng = test.rng
    n = test.build.n_streams
    tick = test.regs["TICK"]
    top = 2.4e6 if test.build.stream_depth >= 32 else 0.6e6
    ring = source.Ring(modules=n, tick=tick, singles_per_s=float(rng.choice([top / 2, top])))
    latest = test.regs["LATE_LIMIT"] / 1.08 / tick * source.CYCLE_PS / 1000
    singles = merged_singles(test, ring, cycles)

    # Space the deliveries wider where a region holds few singles, to keep its fill decided
    spacing = 64 if test.build.stream_depth >= 32 else 128
    arrival = source.deliver(singles, ring, rng, latest_ns=latest, spacing=spacing)
    base = test.now(start)
    offers = []
    for index in range(len(singles)):
        offers.append([start + int(arrival[index]), int(singles.module[index]),
                       base + int(singles.time[index]),
                       {"energy": int(singles.energy[index]), "pos_x": int(singles.pos_x[index]),
                        "pos_y": int(singles.pos_y[index]), "doi": int(singles.doi[index])},
                       singles.kind[index] == PLACED])

    # Turn a few source singles into errors of each kind
    for offer in offers:
        draw = rng.uniform()
        if offer[4]:
            continue
        if draw < 0.02:
            offer[3]["valid"] = 0
        elif draw < 0.03:
            offer[2] = test.now(offer[0]) - test.regs["LATE_LIMIT"] - int(rng.integers(1, 5000))
        elif draw < 0.04:
            offer[2] = test.now(offer[0]) + test.regs["LEAD"] + int(rng.integers(1, 5000))
    offers.sort(key=lambda offer: offer[0])

    # Send some singles older than their stream's last one, but not late
    previous = {}
    for offer in offers:
        cycle, stream, time, fields, placed = offer
        older = previous.get(stream, time) - int(rng.integers(1, 50))
        if (not placed and rng.uniform() < 0.02
                and test.now(cycle) - older <= test.regs["LATE_LIMIT"]):
            offer[2] = older
        elif fields.get("valid", 1):
            previous[stream] = max(previous.get(stream, time), time)
    last = start
    for cycle, stream, time, fields, _ in offers:
        if stop is not None and cycle >= stop:
            continue
        test.single(cycle, stream, time=time, **fields)
        last = max(last, cycle)
    return last


def fill(test, cycle):
    """Burst on every stream, then fill one region past its depth while the others are silent,
    and return the cycle after the last offer."""
    rng = test.rng
    n = test.build.n_streams
    depth = test.build.stream_depth
    stream = int(rng.integers(0, n))
    time = test.now(cycle) - 1000
    for other in range(n):
        for beat in range(4 if other != stream else 0):
            test.single(cycle + beat, other, time=time + 16 * beat + other,
                        **test.random_payload())

    # Fill once the arbiter has emptied the buffers, with every single later than the burst,
    # so none can leave
    cycle += 4 * n + 8
    time += 100
    for number in range(depth + 6):
        test.single(cycle + 2 * number, stream, time=time + 50 * number, **test.random_payload())
    return cycle + 2 * (depth + 6)


def control(test, cycle, length):
    """Snapshot, toggle ENABLE, write and sync under traffic."""
    rng = test.rng
    off = None

    # Take a snapshot and read it back in full
    if rng.uniform() < 0.5:
        test.snapshot_at(cycle + int(rng.integers(0, length)), enable=1)

    # Disable and enable again
    if rng.uniform() < 0.4:
        access = test.disable(cycle + int(rng.integers(0, length)))
        off = (access, test.enable(access + int(rng.integers(1, 200))))

    # Write a configuration register, refused while enabled, and read the value kept
    if rng.uniform() < 0.4:
        access = test.write(cycle + int(rng.integers(0, length)), "WINDOW",
                            int(rng.integers(0, 0x10000)))
        access = test.read(access, "WINDOW")
        test.read(access, "PARAM")

    # Pulse an ignored sync away from the disabled cycles
    if rng.uniform() < 0.4:
        at = cycle + int(rng.integers(0, length))
        if off is None or not off[0] - 5 <= at <= off[1] + 5:
            test.sync(at, ignored=True)


def build(test):
    rng = test.rng
    policies = [int(p) for p in rng.permutation(3)]
    configs = 0

    def next_config():
        nonlocal configs
        configs += 1
        return random_config(test, policies[(configs - 1) % 3])

    cycle = test.start(test.random_accept(10), **next_config()) + 50
    for segment in range(SEGMENTS):
        length = int(rng.integers(3000, 6000))
        choice = rng.uniform()

        # Reset in mid-traffic and cut the rest of the segment away
        if choice < 0.1 or segment == SEGMENTS // 2:
            reset = cycle + int(rng.integers(length // 4, length))
            last = traffic(test, cycle, length, stop=reset)
            test.random_stalls(cycle, last)
            test.reset(reset, int(rng.integers(1, 6)))
            test.sink(reset + 1, 1)
            test.note(f"segment {segment}: reset at {reset}")
            after = test.random_accept(reset + int(rng.integers(0, 40)))
            cycle = test.start(after, **next_config()) + 50
            continue

        last = traffic(test, cycle, length)
        test.random_stalls(cycle, last)
        control(test, cycle, length)

        # Fill the port buffers and a region once the traffic has certainly merged
        if segment == 1 or rng.uniform() < 0.3:
            last = fill(test, last + test.drain_cycles() + 400)

        # Disable only after every ignored sync of the segment
        end = max(last, test.apb_free, cycle + length) + 50
        test.sink(end, 1)

        # Change the configuration, the time base, the acceptance table or all three
        if choice < 0.45:
            cycle = test.reconfigure(end, **next_config())
        elif choice < 0.8:
            value = int(rng.choice([1 << 40, 1 << 20, 1 << 39, 0])) - int(rng.integers(0, 1 << 18))
            cycle = test.resync(end, value & MASK40, **next_config())
        else:
            after = test.quiesce(end)
            after = test.random_accept(after)
            cycle = test.enable(after) + 2
        test.write(cycle, "STATUS", 0x4)
        cycle += 20
    test.finish(cycle, limit=60000)
    test.watchdog = 0


def check(test, run):
    group = test.build.max_group
    prompt = [(s, g) for s in run.sessions for g in s.closed[0]]
    delayed = [(s, g) for s in run.sessions for g in s.closed[1]]
    sizes = {g.size for _, g in prompt}
    assert {group, group + 1, group + 2} <= sizes, sorted(sizes)
    assert max(g.size for _, g in delayed) > group, "no delayed group past MAX_GROUP"
    policies = {s.policy for s, g in prompt if g.size > 2}
    assert policies == {0, 1, 2}, f"multiples under policies {policies} only"

    # Count the delayed window ends met inside and just outside
    stored = {}
    for single in run.singles:
        if single.verdict == "stored":
            stored.setdefault(id(single.session), set()).add(single.u & MASK40)
    edges = {"first": 0, "last": 0, "before": 0, "after": 0}
    for session, g in delayed:
        offsets = {(m.u - g.opener.u) & MASK40 for m in g.members}
        edges["first"] += session.delay in offsets
        edges["last"] += session.delay + session.window in offsets
        times = stored.get(id(session), set())
        edges["before"] += (g.opener.u + session.delay - 1) & MASK40 in times
        edges["after"] += (g.opener.u + session.delay + session.window + 1) & MASK40 in times
    assert min(edges.values()) >= 2, edges

    verdicts = run.verdicts()
    errors = [v for v in ("late", "early", "no_time", "order", "energy") if verdicts.get(v)]
    assert len(errors) >= 3, verdicts
    wanted = ["disabled", "region"] + (["buffer"] if test.build.n_streams > 2 else [])
    for verdict in wanted:
        assert verdicts.get(verdict, 0) > 0, verdicts
    assert len(test.resets) >= 2, "no reset in mid-traffic"
    refused = [a for a in run.accesses if a.write and a.expect_err == 1]
    assert refused, "no refused write"
    test.note(f"prompt sizes {sorted(sizes)}, delayed edges {edges}, verdicts {verdicts}")
