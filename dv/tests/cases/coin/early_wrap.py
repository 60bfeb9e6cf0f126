"""Early singles whose stamps wrap at 2**20 ahead of now."""

SEED = 28
AHEAD = 2000


def traffic(test, cycle, count):
    n = test.build.n_streams
    for step in range(count):
        time = test.now(cycle) + AHEAD
        test.single(cycle, step % n, time=time, **test.random_payload())
        test.single(cycle + 1, (step + 1) % n, time=time + 100, **test.random_payload())
        cycle += 4 * max(1, 16 // n)
    return cycle


def build(test):
    cycle = test.start(POLICY=1, LATE_LIMIT=4096)

    # Place now 40 steps below a stamp wrap, so the early stamps wrap first
    cycle = test.resync(cycle, 9 * (1 << 20) - 40 * 4 * 128)
    cycle = traffic(test, cycle, 80)
    test.finish(cycle)


def check(test, run):
    assert set(run.verdicts()) == {"stored"}, run.verdicts()
    stamps = [s.time40 & ((1 << 20) - 1) for s in run.singles]
    assert min(stamps) < 10000 and max(stamps) > (1 << 20) - 10000, "no early stamp across the wrap"
