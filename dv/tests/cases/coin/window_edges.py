"""Window and delayed window edges."""

SEED = 17
LAG = 150000


def build(test):
    n = test.build.n_streams
    cycle = test.start(POLICY=1)
    window, delay = test.regs["WINDOW"], test.regs["DELAY"]

    # t0 + WINDOW joins, t0 + WINDOW + 1 does not
    for offset in (window, window + 1):
        time = test.now(cycle) - LAG
        test.single(cycle, 0, time=time)
        test.single(cycle + 3, 1 % n, time=time + offset)
        cycle += 80

    # The delayed window's ends, inside and one LSB outside
    for offsets in ((delay, delay + window), (delay - 1, delay + window + 1)):
        time = test.now(cycle) - LAG
        test.single(cycle, 0, time=time)
        for number, offset in enumerate(offsets):
            test.single(cycle + 17 + 3 * number, (number + 1) % n, time=time + offset)
        cycle += 80
    test.finish(cycle)


def check(test, run):
    delayed = [g for s in run.sessions for g in s.closed[1] if g.size > 1]
    assert [g.size for g in delayed] == [3], [g.size for g in delayed]
