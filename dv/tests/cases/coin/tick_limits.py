"""TICK at its extremes and the joint limit rule at its edge."""

SEED = 35
POLICY_ALL_PAIRS = 1
HALF = 1 << 19
MASK40 = (1 << 40) - 1
WRAP_LAG = 198000


def edges(test, cycle, lags):
    """Send one single per lag on rotating streams, each with a partner a few LSB away on
    the next stream in the same cycle, and return the next free cycle."""
    n = test.build.n_streams
    for number, lag in enumerate(lags):
        stream = (2 * number) % n
        time = test.single(cycle, stream, lag=lag, energy=7000 + number)

        # Keep the partner inside the limits whichever edge its single probes
        offset = 3 + number % 5
        if lag - offset < -test.regs["LEAD"]:
            offset = -offset
        test.single(cycle, (stream + 1) % n, time=time + offset, energy=7500 + number)
        cycle += 24
    return cycle


def build(test):
    n = test.build.n_streams
    cycle = test.start(POLICY=POLICY_ALL_PAIRS, TICK=255, LATE_LIMIT=HALF - 2, LEAD=1)

    # Largest late limit, probed at the limit, one past it and at a lag read as early
    late = test.regs["LATE_LIMIT"]
    cycle = edges(test, cycle, [late, late + 1, late + 2, late - 1])

    # The smallest lead beside it
    cycle = edges(test, cycle + 10, [-1, -2, 0, 1])

    # Largest lead with the smallest late limit
    cycle = test.reconfigure(cycle + 20, LATE_LIMIT=1, LEAD=HALF - 2)
    lead = test.regs["LEAD"]
    cycle = edges(test, cycle, [1, 2, 0, -1])
    cycle = edges(test, cycle + 10, [-lead, -lead - 1, -lead - 2, -lead - 3, -lead + 1])

    # TICK of 1, where consecutive cycles are one LSB apart
    cycle = test.reconfigure(cycle + 20, TICK=1, LATE_LIMIT=3000, LEAD=3000)
    window, delay = test.regs["WINDOW"], test.regs["DELAY"]
    for offset in (window, window + 1, delay, delay + window, delay + window + 1):
        time = test.single(cycle, 0, lag=2500)
        test.single(cycle + 1, 1 % n, time=time + offset)
        cycle += offset + 40
    for step in range(3 * n):
        test.single(cycle + step, step % n, lag=2000 + step % 3)
    cycle += 3 * n + 400

    # TICK of 255 across the 40-bit wrap, with delayed members on both sides
    cycle = test.reconfigure(cycle + 20, TICK=255, LATE_LIMIT=200000, LEAD=4096)
    spacing = 12 * max(1, 4 // n)
    cycle = test.resync(cycle, (1 << 40) + WRAP_LAG - 15 * spacing * 255)
    for step in range(30):
        time = test.single(cycle, step % n, lag=WRAP_LAG)
        test.single(cycle + 2, (step + 1) % n, time=time + 100)
        test.single(cycle + 4, (step + 2) % n, time=time + delay + 7)
        cycle += spacing
    test.finish(cycle + 20)


def check(test, run):
    verdicts = run.verdicts()
    assert verdicts.get("late") == 3 and verdicts.get("early") == 4, verdicts
    assert "order" not in verdicts, verdicts
    times = [s.time40 for s in run.singles if s.verdict == "stored"]
    assert min(times) < 1 << 20 and max(times) > MASK40 - (1 << 22), "no 2**40 wrap"
