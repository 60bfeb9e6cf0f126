"""Closing bound with popped and payload-stage keys."""

SEED = 12
LAG = 200000
POLICY_ALL_PAIRS = 1


def build(test):
    n = test.build.n_streams
    window = test.regs["WINDOW"]
    delay = test.regs["DELAY"]
    group = test.build.max_group
    tick = test.regs["TICK"]
    cycle = test.start(POLICY=POLICY_ALL_PAIRS)

    # A full prompt multiple, then a pair opened by the single that closes it
    for round_ in range(3):
        time = test.now(cycle) - LAG
        for member in range(group):
            test.single(cycle + 2 * member, member % n, time=time + member, energy=7000 + member)
        first = time + window + 1
        second = first + window - round_
        test.single(cycle + 2 * group + 2, (group + round_) % n, time=first)
        test.single(cycle + 2 * group + 4, (group + round_ + 1) % n, time=second)
        cycle += 400

    # A full delayed multiple, then a pair just after its window
    time = test.now(cycle) - LAG
    test.single(cycle, 0, time=time)
    for member in range(group - 1):
        test.single(cycle + 16 + 2 * member, (member + 1) % n, time=time + delay + member)
    first = time + delay + window + 1
    test.single(cycle + 2 * group + 20, 1 % n, time=first)
    test.single(cycle + 2 * group + 22, 2 % n, time=first + window)
    cycle += 400

    # Lone pairs whose second single lines up with the steps of the floor
    for phase in (0, 1, tick // 2, tick - 1):
        for second_stream in (0, n - 1):
            time = test.now(cycle) - LAG
            time -= (time + window + phase) % tick
            test.single(cycle, (second_stream + 1) % n, time=time)
            test.single(cycle + 2, second_stream, time=time + window)
            cycle += 300
    test.finish(cycle)


def check(test, run):
    pairs = [g for s in run.sessions for g in s.closed[0] if g.size == 2]
    assert len(pairs) == 3 + 1 + 8, f"{len(pairs)} prompt pairs"
