"""Prompt and delayed records closing together behind a stalled sink."""

SEED = 33
LAG = 255000
POLICY_ALL_PAIRS = 1
POLICY_HIGHEST = 2


def chain(test, cycle, links):
    """Send links whose prompt pair closes with the previous opener's delayed window."""
    n = test.build.n_streams
    delay = test.regs["DELAY"]
    tick = test.regs["TICK"]
    base = test.now(cycle) - LAG
    for link in range(links):
        at = cycle + link * (delay // tick)
        first = (2 * link) % n
        second = (2 * link + 1 + link // n) % n
        test.single(at, first, time=base + link * delay, **test.random_payload())
        test.single(at + 1, second, time=base + link * delay + 10 + link % 7,
                    **test.random_payload())
    return cycle + links * (delay // tick)


def toggle(test, first, last):
    """Drive a random ready pattern from ``first`` and leave the sink ready at ``last``."""
    rng = test.rng
    ready = 1
    for cycle in range(first, last):
        if rng.uniform() < 0.4:
            ready ^= 1
            test.sink(cycle, ready)
    test.sink(last, 1)


def build(test):
    n = test.build.n_streams
    depth = test.build.stream_depth
    links = min(24, (depth - 2) * n // 2)
    cycle = test.start(POLICY=POLICY_ALL_PAIRS)

    # Stall through the whole chain, then release with a ragged ready
    test.sink(cycle, 0)
    end = chain(test, cycle + 10, links)
    release = end + (test.regs["LATE_LIMIT"] - LAG) // test.regs["TICK"] + 400
    toggle(test, release, release + 300)
    cycle = release + 400

    # The same chain with the ready toggling from the start
    cycle = test.reconfigure(cycle + 200)
    end = chain(test, cycle + 10, links)
    toggle(test, cycle, end + 600)
    cycle = end + 700

    # The highest-energy policy, stalled again
    cycle = test.reconfigure(cycle, POLICY=POLICY_HIGHEST)
    test.sink(cycle, 0)
    end = chain(test, cycle + 10, links)
    release = end + (test.regs["LATE_LIMIT"] - LAG) // test.regs["TICK"] + 400
    test.sink(release, 1)
    test.finish(release + 100)


def check(test, run):
    for kind in (0, 1):
        assert len(run.records[kind]) >= 10, (kind, len(run.records[kind]))
    closes = {}
    for session in run.sessions:
        for kind in (0, 1):
            for group in session.closed[kind]:
                if group.records:
                    closes.setdefault(group.close, set()).add(kind)
    both = sum(1 for kinds in closes.values() if kinds == {0, 1})
    assert both >= 10, both
    test.note(f"{both} prompt and delayed groups closing at the same time")
