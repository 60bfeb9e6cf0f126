"""Full region with drops."""

SEED = 8
LAG = 20000


def build(test):
    n = test.build.n_streams
    depth = test.build.stream_depth
    stream = n // 2
    cycle = test.start()

    # Burst past the region's depth, two cycles apart, while nothing else can release it
    time = test.now(cycle) - LAG
    for number in range(depth + 6):
        test.single(cycle + 2 * number, stream, time=time + 300 * number,
                    **test.random_payload())
    last = time + 300 * (depth + 5)
    cycle += 2 * (depth + 6) + 20

    # Older than the last dropped single but newer than the last stored one: order error
    test.single(cycle, stream, time=last - 100)
    test.single(cycle + 3, stream, time=last + 10)

    # A partner only after that check, because a later single elsewhere may release the region
    if n > 1:
        test.single(cycle + 6 + test.build.p_wait, (stream + 1) % n, time=last + 20)

    # Once the region has drained, the stream stores again
    cycle += test.drain_cycles() + 600
    time = test.now(cycle) - LAG
    for number in range(4):
        test.single(cycle + 2 * number, stream, time=time + 300 * number)
    test.finish(cycle + 50)


def check(test, run):
    verdicts = run.verdicts()
    assert verdicts.get("region") == 7, verdicts
    assert verdicts.get("order") == 1, verdicts
