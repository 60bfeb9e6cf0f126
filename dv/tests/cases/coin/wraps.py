"""Stamp and extended time wraps."""

SEED = 19
LAG = 255000


def traffic(test, cycle, count):
    n = test.build.n_streams
    for step in range(count):
        time = test.now(cycle) - LAG
        test.single(cycle, step % n, time=time, **test.random_payload())
        test.single(cycle + 3, (step + 1) % n, time=time + 100, **test.random_payload())
        test.single(cycle + 17, (step + 2) % n, time=time + test.regs["DELAY"] + 20,
                    **test.random_payload())
        cycle += 30 * max(1, 8 // n)
    return cycle


def build(test):
    cycle = test.start(POLICY=1)

    # Stamps wrap about 40 steps in
    cycle = test.resync(cycle, 7 * (1 << 20) + LAG - 40 * 30 * 128)
    cycle = traffic(test, cycle, 80)

    # Extended times wrap at 2**40
    cycle = test.resync(cycle, (1 << 40) + LAG - 40 * 30 * 128)
    cycle = traffic(test, cycle, 80)
    test.finish(cycle)


def check(test, run):
    assert set(run.verdicts()) == {"stored"}, run.verdicts()
    times = [s.time40 for s in run.singles]
    assert min(times) < 1 << 20 and max(times) > (1 << 40) - (1 << 20), "no 2**40 wrap"
