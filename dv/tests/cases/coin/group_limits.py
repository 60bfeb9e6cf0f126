"""Groups of MAX_GROUP, one more, and past SIZE 255."""

SEED = 16
LAG = 255000


def groups(test, cycle):
    n = test.build.n_streams
    size = test.build.max_group
    delay = test.regs["DELAY"]
    for extra in (0, 1):
        time = test.now(cycle) - LAG
        for member in range(size + extra):
            energy = 9900 if member == size else 7000 + 10 * member
            test.single(cycle + 2 * member, member % n, time=time + 2 * member, energy=energy)
        cycle += 40 + 2 * size

        # An opener with MAX_GROUP - 1 delayed members, or MAX_GROUP
        time = test.now(cycle) - LAG
        test.single(cycle, 0, time=time, energy=8000)
        for member in range(size - 1 + extra):
            energy = 9900 if member == size - 1 else 7000 + 10 * member
            test.single(cycle + 17 + 2 * member, (member + 1) % n, time=time + delay + member,
                        energy=energy)
        cycle += 60 + 2 * size
    return cycle + 200


def build(test):
    n = test.build.n_streams
    cycle = test.start(POLICY=1)
    cycle = groups(test, cycle)
    cycle = test.reconfigure(cycle, POLICY=2)
    cycle = groups(test, cycle)

    # Past 255 members where the regions can hold them, in one wide window
    if n * test.build.stream_depth >= 1024:
        cycle = test.reconfigure(cycle, WINDOW=0xFFFF, DELAY=0x10000)
        time = test.now(cycle) - LAG
        for member in range(300):
            test.single(cycle + member, member % n, time=time + 100 * member,
                        energy=7000 + member)
        cycle += 400
    test.finish(cycle)


def check(test, run):
    size = test.build.max_group
    sizes = [g.size for s in run.sessions for g in s.closed[0]]
    assert sizes.count(size) >= 2 and sizes.count(size + 1) >= 2, sizes
    overflow = [g for s in run.sessions for g in s.groups if g.overflow]
    assert len(overflow) == 4 + (test.build.n_streams * test.build.stream_depth >= 1024)
