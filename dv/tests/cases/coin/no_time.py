"""Singles without a valid time."""

SEED = 5
LAG = 120000


def build(test):
    n = test.build.n_streams
    rng = test.rng
    cycle = test.start()
    for step in range(40):
        stream = step % n
        time = test.now(cycle) - LAG
        if step % 3 == 0:
            # Stamps that would be late, early or out of order if they counted
            stamp = time + int(rng.choice([-600000, 300000, -50000]))
            test.single(cycle, stream, time=stamp, valid=0, **test.random_payload())
        else:
            test.single(cycle, stream, time=time, **test.random_payload())
            test.single(cycle + 1, (stream + 1) % n, time=time + 30, **test.random_payload())
        cycle += 30 * max(1, 8 // n)
    test.finish(cycle + 50)


def check(test, run):
    assert run.verdicts().get("no_time") == 14, run.verdicts()
