"""Energy window edges and check order."""

SEED = 6
LAG = 100000
E_LOW = 6000
E_HIGH = 10000


def build(test):
    n = test.build.n_streams
    cycle = test.start(E_LOW=E_LOW, E_HIGH=E_HIGH)
    energies = [E_LOW - 1, E_LOW, E_HIGH, E_HIGH + 1, 0, (1 << 20) - 1, 8000]
    for energy in energies:
        time = test.now(cycle) - LAG
        test.single(cycle, 0, time=time, energy=energy)
        test.single(cycle, 1 % n, time=time + 20, energy=8000)
        cycle += 40

    # No time, late and out of order all come before the energy check
    test.single(cycle, 0, time=test.now(cycle), valid=0, energy=1)
    test.single(cycle + 1, 0, lag=test.regs["LATE_LIMIT"] + 1, energy=1)
    test.single(cycle + 2, 0, lag=LAG + 20000, energy=1)
    test.finish(cycle + 50)


def check(test, run):
    verdicts = run.verdicts()
    assert verdicts.get("energy") == 4, verdicts
    assert verdicts.get("no_time") == 1 and verdicts.get("late") == 1, verdicts
    assert verdicts.get("order") == 1, verdicts
