"""Prompt and delayed groups of every size up to MAX_GROUP + 1."""

SEED = 31
LAG = 255000
POLICY_ALL_PAIRS = 1


def build(test):
    n = test.build.n_streams
    largest = test.build.max_group + 1
    delay = test.regs["DELAY"]
    cycle = test.start(POLICY=POLICY_ALL_PAIRS)
    energy = iter(range(6000, 12000, 11))

    for size in range(1, largest + 1):
        # Send a prompt group of this size
        time = test.now(cycle) - LAG
        for member in range(size):
            test.single(cycle + 2 * member, member % n, time=time + 3 * member,
                        energy=next(energy))
        cycle += 40 + 2 * size

        # Send an opener with size - 1 members in its delayed window
        time = test.now(cycle) - LAG
        test.single(cycle, 0, time=time, energy=next(energy))
        for member in range(size - 1):
            test.single(cycle + 17 + 2 * member, (member + 1) % n, time=time + delay + member,
                        energy=next(energy))
        cycle += 60 + 2 * size
    test.finish(cycle)


def check(test, run):
    largest = test.build.max_group + 1
    for kind, name in ((0, "prompt"), (1, "delayed")):
        sizes = {group.size for session in run.sessions for group in session.closed[kind]}
        absent = [size for size in range(1, largest + 1) if size not in sizes]
        assert not absent, f"no {name} group of size {absent}"
