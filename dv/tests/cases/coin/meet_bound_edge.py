"""Singles at the late edge meeting equal times."""

SEED = 31
POLICY_ALL_PAIRS = 1
SHOTS = 16


def busy(test, first, last, streams, spacing):
    """Keep the arbiter busy with discarded singles on ``streams``."""
    for stream in streams:
        for cycle in range(first + stream % spacing, last, spacing):
            test.single(cycle, stream, time=test.now(cycle), valid=0)


def shots(test, cycle, energy):
    """Fire the shots at the present configuration and return the next free cycle."""
    n = test.build.n_streams
    late_limit = test.regs["LATE_LIMIT"]
    delay = test.regs["DELAY"]
    key, partner = 0, n - 1
    fillers = list(range(1, n - 1))
    third = fillers[0] if fillers else None
    spacing = max(2, n // 2)
    for shot in range(SHOTS):
        edge = cycle + 300
        edge_time = test.now(edge) - late_limit + shot % 3

        # Partners stored long before the edge, one at the key's time and one just after
        test.single(edge - 250, partner, time=edge_time, energy=next(energy))
        if third is not None:
            test.single(edge - 249, third, time=edge_time + 1, energy=next(energy))

        # Saturate the arbiter so the key waits up to two rounds in its buffer
        phase = shot * ((n - 1) // SHOTS + 1) % n
        busy(test, edge - 60 - phase, edge + 3 * n + 20, fillers, spacing)
        test.single(edge - 1, key, time=test.now(edge - 1), valid=0)
        test.single(edge, key, time=edge_time, energy=next(energy))

        # A delayed member names the opener
        test.single(edge + 5, partner, time=edge_time + delay, energy=next(energy))
        cycle = edge + max(3 * n, delay // test.regs["TICK"]) + 200
    return cycle


def build(test):
    energy = iter(range(6000, 12000, 3))
    cycle = test.start(POLICY=POLICY_ALL_PAIRS)
    cycle = shots(test, cycle, energy)

    # The same at both ends of TICK
    cycle = test.reconfigure(cycle, TICK=255)
    cycle = shots(test, cycle, energy)
    cycle = test.reconfigure(cycle, TICK=1, LATE_LIMIT=3000, LEAD=1000,
                             DELAY=300)
    cycle = shots(test, cycle, energy)
    test.finish(cycle)


def check(test, run):
    keys = [s for s in run.singles if s.stream == 0 and s.verdict == "stored"]
    assert len(keys) == 3 * SHOTS, [s.verdict for s in run.singles if s.stream == 0]
    wait = max(s.grant - s.cycle for s in keys)
    test.note(f"longest key wait from take to grant {wait} cycles, P_WAIT {test.build.p_wait}")
    opened = {id(g.opener) for s in run.sessions for g in s.closed[0]}
    assert all(id(s) in opened for s in keys), "a key single does not open its group"
