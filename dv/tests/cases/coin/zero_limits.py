"""Zero late limit, lead and window."""

SEED = 41
POLICY_ALL_PAIRS = 1
STEP = 4
STEPS = 120


def chain(test, cycle):
    """Send a single every STEP cycles with no lag, each one the delayed member of the one
    before, with an equal-time partner now and then and a late and an early probe."""
    n = test.build.n_streams
    for step in range(STEPS):
        at = cycle + STEP * step
        stream = step % n
        test.single(at, stream, lag=0, energy=6000 + step)
        if step % 5 == 0 and n > 2:
            test.single(at, (stream + n // 2) % n, lag=0, energy=9000 + step)
        elif step % 5 == 2:
            test.single(at + 1, (stream + 1) % n, lag=1)
        elif step % 5 == 4:
            test.single(at + 1, (stream + 1) % n, lag=-1)
    return cycle + STEP * STEPS + 200


def build(test):
    cycle = test.start(POLICY=POLICY_ALL_PAIRS, TICK=1, LATE_LIMIT=0, LEAD=0, WINDOW=0,
                       DELAY=STEP)
    cycle = chain(test, cycle)

    # The same chain with the largest TICK, so each step spans many LSB
    cycle = test.reconfigure(cycle, TICK=255, WINDOW=255 * STEP - 1, DELAY=255 * STEP)
    cycle = chain(test, cycle)
    test.finish(cycle)


def check(test, run):
    verdicts = run.verdicts()
    probes = 2 * (STEPS // 5)
    assert verdicts.get("late") == probes and verdicts.get("early") == probes, verdicts
    delayed = [g for s in run.sessions for g in s.closed[1] if g.size >= 2]
    assert len(delayed) >= STEPS, len(delayed)
