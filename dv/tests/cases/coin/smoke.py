"""Smoke test."""

SEED = 1
LAG = 200000
DELAY = 2048


def build(test):
    n = test.build.n_streams
    rng = test.rng
    stretch = -(-16 // n)
    cycle = test.start()
    previous = None

    # Send events a few windows apart, every fifth inside the previous delayed window
    for number in range(60):
        time = test.now(cycle) - LAG
        if number % 5 == 4:
            cycle = previous[0] + 17
            time = previous[1] + DELAY + int(rng.integers(0, 200))
        first = int(rng.integers(0, n))
        size = [1, 2, 2, 3, 2][number % 5]
        streams = [first, (first + n // 2) % n, (first + 1) % n][:size]
        offsets = sorted(int(value) for value in rng.integers(1, 200, size - 1))
        test.single(cycle, streams[0], time=time, **test.random_payload())
        for stream, offset in zip(streams[1:], offsets):
            test.single(cycle + 1, stream, time=time + offset, **test.random_payload())
        previous = (cycle, time)
        cycle += int(rng.integers(24, 40)) * stretch
    test.finish(cycle + 10)


def check(test, run):
    assert run.verdicts() == {"stored": len(test.streams)}, run.verdicts()
    assert run.records[0] and run.records[1], "no prompt or no delayed record"
