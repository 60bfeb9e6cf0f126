"""Random soak of every kind of traffic and control."""

import source

SEED = 38
SEGMENTS = 14
MASK40 = (1 << 40) - 1
HALF = 1 << 19


def random_config(test):
    """Draw a legal configuration."""
    rng = test.rng
    build_ = test.build
    tick = int(rng.choice([64, 100, 128, 200, 255]))
    lead = int(rng.integers(1000, 40000))

    # A late limit a little above the longest delivery lag keeps the regions decided
    cycles = int(rng.integers(700, min(1900, (HALF - lead - 1) // (tick * 1.08))))
    late_limit = int(tick * cycles * 1.08)
    window = int(rng.integers(20, 1200))
    delay = int(rng.integers(window + 1, min(build_.largest_delay(window), 30000) + 1))
    config = {"TICK": tick, "LEAD": lead, "LATE_LIMIT": late_limit, "WINDOW": window,
              "DELAY": delay, "POLICY": int(rng.integers(0, 3))}
    if rng.uniform() < 0.5:
        config["E_LOW"] = int(rng.integers(4000, 7000))
        config["E_HIGH"] = int(rng.integers(9000, 11000))
    else:
        config["E_LOW"] = 0
        config["E_HIGH"] = 0xFFFFF
    return config


def traffic(test, start, cycles, stop=None):
    """Send source traffic with injected errors up to ``stop`` and return the last offer cycle."""
    rng = test.rng
    n = test.build.n_streams
    tick = test.regs["TICK"]
    top = 2.4e6 if test.build.stream_depth >= 32 else 1.2e6
    ring = source.Ring(modules=n, tick=tick, singles_per_s=float(rng.choice([top / 2, top])))
    latest = test.regs["LATE_LIMIT"] / 1.08 / tick * source.CYCLE_PS / 1000
    singles = source.simulate(ring, rng, cycles * source.CYCLE_PS)
    arrival = source.deliver(singles, ring, rng, latest_ns=latest)
    base = test.now(start)
    offers = []
    for index in range(len(singles)):
        offers.append([start + int(arrival[index]), int(singles.module[index]),
                       base + int(singles.time[index]),
                       {"energy": int(singles.energy[index]), "pos_x": int(singles.pos_x[index]),
                        "pos_y": int(singles.pos_y[index]), "doi": int(singles.doi[index])}])

    # Turn a few singles into errors of each kind
    for offer in offers:
        draw = rng.uniform()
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
        cycle, stream, time, fields = offer
        older = previous.get(stream, time) - int(rng.integers(1, 50))
        if rng.uniform() < 0.02 and test.now(cycle) - older <= test.regs["LATE_LIMIT"]:
            offer[2] = older
        elif fields.get("valid", 1):
            previous[stream] = max(previous.get(stream, time), time)
    last = start
    for cycle, stream, time, fields in offers:
        if stop is not None and cycle >= stop:
            continue
        test.single(cycle, stream, time=time, **fields)
        last = max(last, cycle)
    return last


def build(test):
    rng = test.rng
    test.random_accept(10)
    cycle = test.start(**random_config(test)) + 50

    for segment in range(SEGMENTS):
        length = int(rng.integers(2000, 4500))
        choice = rng.uniform()

        # Reset in mid-traffic, the rest of the segment cut away
        if choice < 0.15 or segment == SEGMENTS // 2:
            reset = cycle + int(rng.integers(200, length))
            last = traffic(test, cycle, length, stop=reset)
            test.random_stalls(cycle, last)
            test.reset(reset, int(rng.integers(1, 6)))
            test.sink(reset + 1, 1)
            test.note(f"segment {segment}: reset at {reset}")
            cycle = test.start(reset + int(rng.integers(0, 40)), **random_config(test)) + 50
            continue

        last = traffic(test, cycle, length)
        test.random_stalls(cycle, last)

        # Snapshot read back in full under traffic
        if rng.uniform() < 0.4:
            test.snapshot_at(cycle + int(rng.integers(0, length)), enable=1)

        # Disable and enable again under traffic
        if rng.uniform() < 0.3:
            access = test.disable(cycle + int(rng.integers(0, length)))
            test.enable(access + int(rng.integers(1, 200)))

        # Ignored syncs under traffic
        if rng.uniform() < 0.3:
            test.sync(cycle + int(rng.integers(0, length)), ignored=True)
        end = max(last, test.apb_free) + 50
        test.sink(end, 1)

        # Change the configuration, the time base or both
        if choice < 0.45:
            cycle = test.reconfigure(end, **random_config(test))
        elif choice < 0.75:
            value = int(rng.choice([1 << 40, 1 << 20, 1 << 39, 0])) - int(rng.integers(0, 1 << 18))
            cycle = test.resync(end, value & MASK40, **random_config(test))
        else:
            after = test.quiesce(end)
            after = test.random_accept(after)
            cycle = test.enable(after) + 2
        test.write(cycle, "STATUS", 0x4)
        cycle += 20
    test.finish(cycle, limit=60000)
    test.watchdog = 0


def check(test, run):
    verdicts = run.verdicts()
    assert verdicts.get("stored", 0) > 0.6 * len(test.streams), verdicts
    errors = [v for v in ("late", "early", "no_time", "order", "energy") if verdicts.get(v)]
    assert len(errors) >= 3, verdicts
    assert len(test.resets) >= 2, "no reset in mid-traffic"
    test.note(f"verdicts {verdicts}")
