"""Late and early limits."""

SEED = 3
POLICY_ALL_PAIRS = 1


def send_limits(test, cycle, late_limit, lead):
    """Send on each stream: late by one, at the limit, at the lead, early by one."""
    streams = range(min(test.build.n_streams, 4))
    for stream in streams:
        test.single(cycle, stream, lag=late_limit + 1)
        test.single(cycle + 1, stream, lag=late_limit, energy=7000 + stream)
    cycle += 40
    for stream in streams:
        test.single(cycle, stream, lag=-lead, energy=7100 + stream)
        test.single(cycle + 1, stream, lag=-lead - 1)
    cycle += 40

    # The 20-bit lag at its extremes, late and early
    test.single(cycle, 0, lag=(1 << 19) - 1)
    test.single(cycle + 1, 0, lag=-(1 << 19))
    return cycle + 40


def build(test):
    cycle = test.start(POLICY=POLICY_ALL_PAIRS)
    cycle = send_limits(test, cycle, test.regs["LATE_LIMIT"], test.regs["LEAD"])
    cycle = test.reconfigure(cycle + 2000, LATE_LIMIT=400000, LEAD=100000)
    cycle = send_limits(test, cycle, 400000, 100000)
    test.finish(cycle + 100)


def check(test, run):
    verdicts = run.verdicts()
    n = min(test.build.n_streams, 4)
    assert verdicts.get("late") == 2 * n + 2, verdicts
    assert verdicts.get("early") == 2 * n + 2, verdicts
    assert verdicts.get("stored") == 4 * n, verdicts
