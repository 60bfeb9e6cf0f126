"""Sink ready toggling every cycle while prompt and delayed records wait."""

SEED = 45
POLICY_ALL_PAIRS = 1
MARGIN = 6000
MEMBERS = 4
DELAYED = 3


def events(test, start, count):
    """Send ``count`` events, each a prompt multiple and a delayed multiple that is also a
    prompt multiple, and return the cycle after the last take."""
    n = test.build.n_streams
    delay, window = test.regs["DELAY"], test.regs["WINDOW"]
    lag = test.regs["LATE_LIMIT"] - MARGIN
    base = test.now(start) - lag + 200 * test.regs["TICK"]
    singles = []
    for event in range(count):
        time = base + event * (delay + window + 500)
        first = (3 * event) % n
        for member in range(MEMBERS):
            singles.append((time + 10 * member, (first + member) % n))
        for member in range(DELAYED):
            singles.append((time + delay + 5 + 4 * member, (first + member + 1) % n))

    # Take in time order, at most one a cycle, so every stream stays in order
    cycle = start
    for time, stream in sorted(singles):
        cycle = max(cycle + 1, test.cycle_at(time + lag, start))
        test.single(cycle, stream, time=time, **test.random_payload())
    return cycle + 1


def alternate(test, first, last, pattern):
    """Drive the sink with ``pattern`` repeated from ``first`` to ``last``, then ready."""
    for cycle in range(first, last):
        test.sink(cycle, pattern[(cycle - first) % len(pattern)])
    test.sink(last, 1)


def settle(test, cycle):
    """Return the cycle from which every group of the singles taken by ``cycle`` can close."""
    return cycle + MARGIN // test.regs["TICK"] + test.build.lat_fixed + 40


def build(test):
    n = test.build.n_streams
    depth = test.build.stream_depth
    count = max(1, min(8, (depth - 1) * n // (MEMBERS + DELAYED)))
    cycle = test.start(POLICY=POLICY_ALL_PAIRS)
    records = count * (MEMBERS * (MEMBERS - 1) // 2 + 2 * DELAYED)

    # Stall until every record of both kinds waits, then release one cycle in two
    test.sink(cycle, 0)
    last = events(test, cycle + 2, count)
    release = settle(test, last)
    alternate(test, release, release + 4 * records + 200, (1, 0))
    cycle = test.quiesce(release + 4 * records + 210, enable=1)

    # Toggle ready from before the first single, in both phases
    for pattern in ((0, 1), (1, 0)):
        last = events(test, cycle + 2, count)
        stop = settle(test, last) + 4 * records + 200
        alternate(test, cycle, stop, pattern)
        cycle = test.quiesce(stop + 10, enable=1)

    # Stall, then release one cycle in four
    test.sink(cycle, 0)
    last = events(test, cycle + 2, count)
    release = settle(test, last)
    alternate(test, release, release + 8 * records + 200, (0, 0, 0, 1))
    cycle = test.quiesce(release + 8 * records + 210, enable=1)
    test.finish(cycle)


def check(test, run):
    for kind in (0, 1):
        assert len(run.records[kind]) >= 4, (kind, len(run.records[kind]))
    verdicts = run.verdicts()
    assert set(verdicts) == {"stored"}, verdicts
    test.note(f"{len(run.records[0])} prompt and {len(run.records[1])} delayed records")
