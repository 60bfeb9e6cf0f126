"""Reset in mid-traffic."""

SEED = 21
LAG = 200000
LENGTH = 5


def traffic(test, cycle, count):
    n = test.build.n_streams
    for step in range(count):
        time = test.now(cycle) - LAG
        test.single(cycle, step % n, time=time, **test.random_payload())
        test.single(cycle + 3, (step + 1) % n, time=time + 50, **test.random_payload())
        cycle += 30 * max(1, 8 // n)
    return cycle


def build(test):
    n = test.build.n_streams
    cycle = test.start(POLICY=1)
    cycle = traffic(test, cycle, 50)

    # Reset while singles, groups and records are held
    reset = cycle - 20
    test.reset(reset, LENGTH)
    first = reset + LENGTH
    test.sync(reset + 1, ignored=True)
    test.sync(first)
    test.single(reset + 2, 0, time=0)
    test.single(first, 1 % n, time=0)

    # Accesses offered in the first cycle after reset
    after = test.read(first, "STATUS")
    after = test.read(after, "CNT_TAKEN")
    after = test.write(after, "CTRL", 3)
    after = test.read(after, "CNT_TAKEN")
    cycle = traffic(test, max(after + 2, cycle + 50), 20)
    test.finish(cycle)


def check(test, run):
    lost = [s for s in run.singles if s.rst == 1 and s.verdict == "stored"]
    assert lost, "no single held at the reset"
    early = [s for s in run.singles if s.rst == 2 and s.cycle <= test.resets[-1][0] + LENGTH + 1]
    assert all(s.verdict == "disabled" for s in early), [s.verdict for s in early]
