"""Resets at several points of the traffic."""

import thy_coin_model as model

SEED = 34
LAG = 258000
LATE_LIMIT = 262144
TICK = 128
POLICY_ALL_PAIRS = 1


def pairs(test, cycle, count, spacing=24, stop=None):
    """Send pairs with a delayed member, close to the late limit so they merge soon, and none
    from ``stop`` on."""
    n = test.build.n_streams
    delay = test.regs["DELAY"]
    for step in range(count):
        if stop is not None and cycle + 4 >= stop:
            break
        time = test.now(cycle) - LAG
        test.single(cycle, step % n, time=time, **test.random_payload())
        test.single(cycle + 2, (step + 1) % n, time=time + 40, **test.random_payload())
        test.single(cycle + 4, (step + 2) % n, time=time + delay + 5, **test.random_payload())
        cycle += spacing * max(1, 8 // n)
    return cycle


def restart(test, cycle, length, **config):
    """Reset for ``length`` cycles and return the first cycle after it, with an access and a
    single offered in that cycle."""
    test.reset(cycle, length)
    first = cycle + length
    test.single(first, test.build.n_streams - 1, time=0)
    test.read(first, "STATUS")
    return test.start(first, **config) + 2


def build(test):
    n = test.build.n_streams
    cycle = test.start(POLICY=POLICY_ALL_PAIRS)

    # Mid-group, at three offsets into a stretch of pairs
    for offset in (7, 30, 61):
        reset = cycle + offset + (LATE_LIMIT - LAG) // TICK
        pairs(test, cycle, 12, stop=reset)
        cycle = restart(test, reset, 3, POLICY=POLICY_ALL_PAIRS)

    # Mid-drain, with the records of a backlog still held
    cycle = pairs(test, cycle + 20, 10)
    access = test.disable(cycle + 2)
    cycle = restart(test, access + 15, 2, POLICY=POLICY_ALL_PAIRS)

    # During a snapshot's read-back, then reads of the cleared copies
    cycle = pairs(test, cycle + 20, 8)
    access = test.write(cycle, "CTRL", 3)
    for name in ("CNT_TAKEN", "CNT_MERGED", "CNT_PROMPT_RECORDS", "SNAP_NOW_LO", "CNT_LONE"):
        access = test.read(access, name)
    test.reset(access - 3, 1)
    after = access + 2
    for name in ("CNT_TAKEN", "CNT_MERGED", "SNAP_NOW_LO"):
        after = test.read(after, name)
    after = test.read(after, model.PKG["REG_CNT_STORED_BASE"])
    cycle = test.start(after + 2, POLICY=POLICY_ALL_PAIRS)

    # With the sink stalled and records waiting, the sink still stalled after the reset
    test.sink(cycle, 0)
    backlog = min(14, (test.build.stream_depth - 2) * n // 3)
    cycle = pairs(test, cycle + 5, backlog)
    cycle += 400
    test.reset(cycle, 4)
    test.sink(cycle + 30, 1)
    cycle = test.start(cycle + 40, POLICY=POLICY_ALL_PAIRS)

    # Reset again before a stalled record leaves, with ready back in the first cycle after it
    test.sink(cycle, 0)
    cycle = pairs(test, cycle + 5, min(6, backlog)) + 400
    test.reset(cycle, 1)
    test.sink(cycle + 1, 1)
    cycle = test.start(cycle + 3, POLICY=POLICY_ALL_PAIRS)
    cycle = pairs(test, cycle, 10 if n > 2 else 6)
    test.finish(cycle + 20)


def check(test, run):
    held = [s for s in run.singles if s.verdict == "stored" and s.rst < len(test.resets) - 1]
    assert held, "no stored single before the last reset"
    cut = [g for s in run.sessions for kind in (0, 1) for g in s.closed[kind] if g.optional]
    assert cut, "no group cut by a reset"
    test.note(f"{len(cut)} groups cut by a reset, {len(run.sessions)} sessions")
