"""Disable and drain with the sink stalled."""

SEED = 20
LAG = 200000


def build(test):
    n = test.build.n_streams
    cycle = test.start()

    # Disable with nothing held, then write in the very next access
    after = test.disable(cycle)
    after = test.write(after, "WINDOW", 300)
    after = test.read(after, "WINDOW")
    cycle = test.enable(after) + 2

    # Pairs whose records back up behind a stalled sink
    test.sink(cycle + 100, 0)
    steps = min(40, (test.build.stream_depth - 2) * n // 2)
    for step in range(steps):
        time = test.now(cycle) - LAG
        test.single(cycle, step % n, time=time, **test.random_payload())
        test.single(cycle + 3, (step + 1) % n, time=time + 40, **test.random_payload())
        cycle += 25 * max(1, 8 // n)

    # Disable while everything is held, then try a write and a sync
    after = test.disable(cycle)
    after = test.write(after, "WINDOW", 256)
    after = test.read(after, "STATUS")
    test.sync(after + 2, ignored=True)
    after = test.read(after + 3, "STATUS")
    after = test.write(after, "STATUS", 0x4)
    after = test.read(after, "STATUS")

    # Release the sink much later and wait for the drain to end
    release = cycle + test.drain_cycles() + 3000
    test.sink(release, 1)
    test.poll(after, "STATUS", 1, 1, release - after + test.drain_cycles() + 4000)
    after = test.poll_end() + 10
    after = test.write(after, "WINDOW", 256)
    after = test.snapshot_at(after, enable=0)
    test.end(after + 200)


def check(test, run):
    windows = [a.expect_err for a in run.accesses if a.write and a.addr == 0x010]
    assert windows == [0, 1, 0], windows
