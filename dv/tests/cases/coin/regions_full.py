"""Every region but one full at the same time."""

SEED = 42
LAG = 1000
EXTRA = 3
POLICY_HIGHEST = 2


def build(test):
    n = test.build.n_streams
    depth = test.build.stream_depth
    silent = n - 1
    filling = list(range(n - 1))
    cycle = test.start(POLICY=POLICY_HIGHEST)

    # Fill in rounds over the streams while the silent stream's floor holds the merge back
    for _ in range(depth + EXTRA):
        for stream in filling:
            test.single(cycle, stream, lag=LAG, **test.random_payload())
            cycle += 1

    # A pair on the silent stream and its neighbour after the drain
    cycle += test.drain_cycles()
    time = test.now(cycle) - 200000
    test.single(cycle, silent, time=time)
    test.single(cycle + 2, 0, time=time + 40)
    test.finish(cycle + 40, limit=20000)


def check(test, run):
    n = test.build.n_streams
    drops = {}
    for single in run.singles:
        if single.verdict == "region":
            drops.setdefault(single.stream, []).append(single.grant)
    assert set(drops) == set(range(n - 1)), sorted(drops)
    last_first = max(min(grants) for grants in drops.values())
    first_last = min(max(grants) for grants in drops.values())
    assert last_first < first_last, "the regions were not full together"
    test.note(f"every filling region full from cycle {last_first} to {first_last}")
