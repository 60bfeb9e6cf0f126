"""Long sink stall with the sources going on."""

SEED = 9
TICK = 64
LEAD = 4096
LATE_LIMIT = (1 << 19) - 1 - LEAD
POLICY_HIGHEST = 2
SPAN = 1 << 20


def discard(test, cycle, stream, number):
    """Send a single that rules 1 to 3 discard, so it never needs region space."""
    if number % 2:
        test.single(cycle, stream, lag=-LEAD - 1 - number)
    else:
        test.single(cycle, stream, time=test.now(cycle), valid=0)


def build(test):
    n = test.build.n_streams
    depth = test.build.stream_depth
    p_wait = test.build.p_wait
    rng = test.rng
    blocker = n - 1
    others = list(range(n - 1))
    cycle = test.start(TICK=TICK, LEAD=LEAD, LATE_LIMIT=LATE_LIMIT, POLICY=POLICY_HIGHEST)

    # Pairs with the sink ready, close to the late limit so they leave early
    for step in range(8):
        first = step % n
        time = test.now(cycle) - LATE_LIMIT + 2000
        test.single(cycle, first, time=time, **test.random_payload())
        test.single(cycle + 1, (first + 1) % n, time=time + 30, **test.random_payload())
        cycle += 20
    stall = cycle + 600
    test.sink(stall, 0)

    # Fill every other region while the blockers are silent, so nothing can leave
    cycle = stall + 10
    for _ in range(depth + 3):
        for stream in others:
            test.single(cycle, stream, lag=0, **test.random_payload())
            cycle += 1

    # Then fill the blocker, later in time than every stored single, and keep it sending
    # while its own first single cannot leave yet
    cycle += p_wait + 10
    first_blocker = cycle
    open_until = first_blocker + LATE_LIMIT // TICK
    number = 0
    while cycle < open_until:
        test.single(cycle, blocker, lag=0, **test.random_payload())
        if cycle > first_blocker + 8 * (depth + 4):
            discard(test, cycle + 1, others[number % len(others)], number)
        number += 1
        cycle += 8

    # Only discards until the stall has lasted more than 2**20 LSB
    release = stall + SPAN // TICK + 200
    while cycle < release:
        stream = int(rng.integers(0, n))
        discard(test, cycle, stream, number)
        number += 1
        cycle += 5
    test.sink(release, 1)

    # Wait for the block to drain with the sources silent, then check that good singles store
    cycle = test.quiesce(release + 10, margin=500, limit=80000, enable=1)
    for step in range(3 * n):
        first = step % n
        time = test.now(cycle) - 20000
        test.single(cycle, first, time=time, **test.random_payload())
        test.single(cycle + 2, (first + 1) % n, time=time + 50, **test.random_payload())
        cycle += 12

    # Let those pairs leave first, so the regions are known to be empty for the burst
    cycle = test.quiesce(cycle + 10, margin=500, limit=80000, enable=1)

    # Two streams at a single a cycle each, more than one grant a cycle can drain
    time = test.now(cycle) - 20000
    for step in range(8):
        test.single(cycle + step, 0, time=time + 100 * step, **test.random_payload())
        test.single(cycle + step, 1, time=time + 100 * step + 50, **test.random_payload())
    cycle += 40
    test.finish(cycle + 20, limit=60000)
    test.watchdog = 0


def check(test, run):
    verdicts = run.verdicts()
    assert verdicts.get("region", 0) > test.build.n_streams, verdicts
    assert "late" not in verdicts and "order" not in verdicts, verdicts
    full = {s.stream for s in run.singles if s.verdict == "region"}
    assert full == set(range(test.build.n_streams)), f"regions never full: {full}"
    assert verdicts.get("buffer", 0) > 0, verdicts
