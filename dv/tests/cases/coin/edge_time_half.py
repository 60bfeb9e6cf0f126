"""Groups, merge order and order errors across 2**32, 2**39 and 2**40."""

SEED = 44
LAG = 30000
LEAD_IN = 50000
LATE_LIMIT = 40000
MASK40 = (1 << 40) - 1
MASK32 = (1 << 32) - 1
POLICY_ALL_PAIRS = 1
BOUNDARIES = (1 << 39, 1 << 32, 1 << 40)


def pairs(test, start, first, last, step):
    """Send a pair with a delayed member for every ``step`` LSB of time in [first, last]."""
    n = test.build.n_streams
    delay = test.regs["DELAY"]
    cycle = 0
    for number, time in enumerate(range(first, last, step)):
        cycle = test.cycle_at(time + LAG, start)
        stream = number % n
        test.single(cycle, stream, time=time, **test.random_payload())
        test.single(cycle + 1, (stream + 1) % n, time=time + 40 + number,
                    **test.random_payload())
        test.single(cycle + 2, (stream + 2) % n, time=time + delay + 17,
                    **test.random_payload())
    return cycle + 3


def cluster(test, start, boundary):
    """Send singles on both sides of ``boundary``, taken out of time order across streams."""
    n = test.build.n_streams
    delay, window, tick = test.regs["DELAY"], test.regs["WINDOW"], test.regs["TICK"]
    high, low = n - 1, 0
    third = n // 2 if n > 2 else low
    at = test.cycle_at(boundary + LAG, start)

    # Open a delayed window that starts five LSB below the boundary
    test.single(at - (delay + 5) // tick - 1, low, time=boundary - delay - 5,
                **test.random_payload())

    # Take the later single first, then earlier ones on lower streams, then the far edges
    test.single(at, high, time=boundary + 5, **test.random_payload())
    test.single(at + 1, low, time=boundary - 5, **test.random_payload())
    test.single(at + 2, third, time=boundary - 3, **test.random_payload())
    test.single(at + 4, low, time=boundary - 5 + window, **test.random_payload())
    test.single(at + 6, high, time=boundary - 4 + window, **test.random_payload())

    # Go back across the boundary on one stream, then return to its last time
    test.single(at + 8, high, time=boundary - 1, **test.random_payload())
    test.single(at + 10, high, time=boundary - 4 + window, **test.random_payload())
    return at + 12


def now_read(test, cycle):
    """Snapshot and read back the time around the cycle given."""
    access = test.write(cycle, "CTRL", 3)
    access = test.read(access, "SNAP_NOW_LO")
    return test.read(access, "SNAP_NOW_HI")


def build(test):
    cycle = test.start(POLICY=POLICY_ALL_PAIRS, LATE_LIMIT=LATE_LIMIT)
    for boundary in BOUNDARIES:
        cycle = test.resync(cycle, (boundary - LEAD_IN) & MASK40)

        # Snapshot the time just before and just after now passes the boundary
        crossing = test.cycle_at(boundary, cycle)
        now_read(test, crossing - 2)
        now_read(test, crossing)

        pairs(test, cycle, boundary - LEAD_IN + 2000, boundary - 6000, 7000)
        cluster(test, cycle, boundary)
        cycle = pairs(test, cycle, boundary + 6000, boundary + 60000, 7000)
    test.finish(cycle + 20)


def check(test, run):
    verdicts = run.verdicts()
    assert verdicts.get("order") == len(BOUNDARIES), verdicts
    assert set(verdicts) == {"stored", "order"}, verdicts
    for boundary in BOUNDARIES:
        near = [g for s in run.sessions for kind in (0, 1) for g in s.closed[kind]
                if g.opener.u < boundary <= g.last.u]
        kinds = {g.kind for g in near}
        assert kinds == {0, 1}, f"no prompt and delayed group across {boundary:#x}: {kinds}"
    test.note(f"{len(run.records[0])} prompt and {len(run.records[1])} delayed records")
