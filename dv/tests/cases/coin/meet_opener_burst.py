"""One single closing every waiting opener at once."""

SEED = 40
LAG = 200000
WINDOW = 100
POLICY_ALL_PAIRS = 1


def burst(test, cycle, members):
    """Queue openers one window apart, then a later single on every stream."""
    n = test.build.n_streams
    delay = test.regs["DELAY"]
    count = min(-(-(delay + WINDOW + 1) // (WINDOW + 1)), (test.build.stream_depth - 4) * n)
    base = test.now(cycle) - LAG
    for number in range(count):
        test.single(cycle + number, number % n, time=base + number * (WINDOW + 1),
                    energy=7000 + number)

    # Delayed members for the last openers only, on the second stream
    last = base + (count - 1) * (WINDOW + 1)
    at = cycle + count
    for number in range(count - members, count):
        time = base + number * (WINDOW + 1) + delay + 3
        if time > last:
            test.single(at, number % n, time=time, energy=9000 + number)
            at += 1

    # Far singles past every delayed window release the merge on every stream
    far = base + count * (WINDOW + 1) + delay + WINDOW + 50
    for stream in range(n):
        test.single(at + 2 + stream, stream, time=far + stream)
    return at + n + 400, count


def build(test):
    build_ = test.build
    delay = min(build_.largest_delay(WINDOW), 6000)
    cycle = test.start(POLICY=POLICY_ALL_PAIRS, WINDOW=WINDOW, DELAY=delay)
    cycle, count = burst(test, cycle, 0)
    test.note(f"{count} openers closed by one single")
    cycle = test.snapshot_at(test.quiesce(cycle, enable=1))
    cycle, _ = burst(test, cycle + 20, 4)
    cycle = test.snapshot_at(test.quiesce(cycle, enable=1))
    test.finish(cycle + 20)


def check(test, run):
    closers = {}
    for session in run.sessions:
        for group in session.closed[1]:
            if group.after is not None:
                closers[id(group.after)] = closers.get(id(group.after), 0) + 1
    most = max(closers.values())
    test.note(f"largest number of openers closed by one single: {most}")
    assert most >= 8, most
