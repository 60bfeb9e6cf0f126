"""Order errors and the last accepted time."""

SEED = 4
LAG = 150000


def build(test):
    n = test.build.n_streams
    other = n - 1
    cycle = test.start()
    base = test.now(cycle) - LAG

    # Older than the last accepted single, then equal to it
    for step, offset in enumerate([1000, 999, 1000, 998, 1200]):
        test.single(cycle + 3 * step, 0, time=base + offset)

    # A single without time or a late one does not move the last accepted time
    test.single(cycle + 15, 0, time=base + 1250, valid=0)
    test.single(cycle + 18, 0, time=base + 1210)
    test.single(cycle + 21, 0, lag=test.regs["LATE_LIMIT"] + 5)
    test.single(cycle + 24, 0, time=base + 1220)
    test.single(cycle + 2, other, time=base + 1100)
    last = base + 1220
    cycle += 300

    # A stream far behind the others is no order error
    base = test.now(cycle) - LAG
    for step in range(6):
        test.single(cycle + step, other, time=base + 100 * step)
    test.single(cycle + 10, 0, time=last + 100)
    test.single(cycle + 13, 0, time=last + 100)
    test.single(cycle + 16, 0, time=last + 99)
    cycle += 200

    # A raised LATE_LIMIT forgets the last accepted time
    late = test.single(cycle, 0, lag=1000)
    cycle = test.reconfigure(cycle + 10, LATE_LIMIT=500000)
    test.single(cycle, 0, time=late - 500)
    test.single(cycle + 1, other, time=late - 400)
    test.single(cycle + 4, 0, time=late - 600)
    test.finish(cycle + 100)


def check(test, run):
    verdicts = run.verdicts()
    assert verdicts.get("order") == 4, verdicts
    assert verdicts.get("late") == 1, verdicts
    assert "buffer" not in verdicts, verdicts
