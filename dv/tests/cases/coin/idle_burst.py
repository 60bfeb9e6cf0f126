"""Idle stream, then every stream bursting."""

SEED = 7
LAG = 240000
POLICY_HIGHEST = 2


def build(test):
    n = test.build.n_streams
    rng = test.rng
    cycle = test.start(POLICY=POLICY_HIGHEST)

    # Pairs among every stream but the last, which stays idle
    busy = max(1, n - 1)
    for step in range(30):
        time = test.now(cycle) - LAG
        first = step % busy
        second = (first + 1 + step // busy) % busy if busy > 1 else first
        test.single(cycle, first, time=time, **test.random_payload())
        test.single(cycle + 3, second, time=time + int(rng.integers(0, 250)),
                    **test.random_payload())
        cycle += 25 * max(1, 16 // n)
    cycle += 500

    # Every stream offers four singles on back-to-back cycles, so port buffers overflow
    for _ in range(3):
        time = test.now(cycle) - LAG
        for stream in range(n):
            for beat in range(4):
                test.single(cycle + beat, stream, time=time + 128 * beat + stream,
                            **test.random_payload())
        cycle += 600
    test.finish(cycle)


def check(test, run):
    verdicts = run.verdicts()
    if test.build.n_streams > 2:
        assert verdicts.get("buffer", 0) > 0, verdicts
