"""Equal times across and within streams."""

SEED = 2
LAG = 200000
POLICY_ALL_PAIRS = 1


def build(test):
    n = test.build.n_streams
    last = n - 1
    cycle = test.start(POLICY=POLICY_ALL_PAIRS)
    energy = iter(range(6000, 9000, 7))

    # Higher stream taken first, lower stream merged first
    time = test.now(cycle) - LAG
    test.single(cycle, last, time=time, energy=next(energy))
    test.single(cycle + 5, 0, time=time, energy=next(energy))
    cycle += 60

    # Two equal times in one stream and one in another
    time = test.now(cycle) - LAG
    test.single(cycle, 0, time=time, energy=next(energy))
    test.single(cycle + 1, 0, time=time, energy=next(energy))
    test.single(cycle, last, time=time, energy=next(energy))
    cycle += 60

    # As many streams as a group keeps, all at one time, taken in reverse order
    time = test.now(cycle) - LAG
    streams = list(range(min(n, test.build.max_group)))
    for offset, stream in enumerate(reversed(streams)):
        test.single(cycle + offset, stream, time=time, energy=next(energy))
    cycle += 60

    # A delayed window holding two singles of equal time, and one of the opener's time
    time = test.now(cycle) - LAG
    delay = test.regs["DELAY"]
    test.single(cycle, 0, time=time, energy=next(energy))
    test.single(cycle, last, time=time + delay, energy=next(energy))
    test.single(cycle + 3, 0, time=time + delay, energy=next(energy))
    test.single(cycle + 6, 0, time=time + delay, energy=next(energy))
    test.finish(cycle + 80)


def check(test, run):
    assert run.verdicts() == {"stored": len(test.streams)}, run.verdicts()
    first = run.records[0][0]
    assert first.pair[0].stream == 0, "the lower stream must lead an equal-time pair"
