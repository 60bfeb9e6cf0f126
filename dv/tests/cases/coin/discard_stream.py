"""One stream of back-to-back discards."""

SEED = 13
LAG = 200000


def build(test):
    n = test.build.n_streams
    rng = test.rng
    noisy = n // 2
    quiet = [s for s in range(n) if s != noisy]
    lead = test.regs["LEAD"]
    cycle = test.start()
    start = cycle

    # Set a high last accepted time, so older singles are order errors
    test.single(cycle, noisy, lag=-lead)
    high = test.now(cycle) + lead
    for step in range(1, 3000):
        kind = step % 3
        at = cycle + step
        if kind == 0:
            test.single(at, noisy, time=test.now(at), valid=0)
        elif kind == 1:
            test.single(at, noisy, lag=-lead - 1 - step % 100)
        else:
            test.single(at, noisy, time=min(high - 1, test.now(at) - LAG))

    # Normal pairs among the other streams
    at = start + 5
    while at < start + 2900:
        time = test.now(at) - LAG
        first = quiet[int(rng.integers(0, len(quiet)))]
        second = quiet[int(rng.integers(0, len(quiet)))]
        test.single(at, first, time=time, **test.random_payload())
        test.single(at + 4, second, time=time + int(rng.integers(0, 200)) + 1,
                    **test.random_payload())
        at += int(rng.integers(20, 60)) * max(1, 8 // len(quiet))
    test.finish(start + 3100)


def check(test, run):
    verdicts = run.verdicts()
    for name in ("no_time", "early", "order"):
        assert verdicts.get(name, 0) > 500, verdicts
