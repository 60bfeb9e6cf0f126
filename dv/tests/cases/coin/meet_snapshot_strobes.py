"""Snapshots and ENABLE changes in cycles with counter strobes."""

import thy_coin_model as model

SEED = 32
LAG = 260000
ROUNDS = 4
POLICY = 2


def burst(test, first, last, streams):
    """Offer a single on every stream in every cycle, mixing kept and discarded ones."""
    rng = test.rng
    kinds = 4 if test.build.n_streams > 4 else 8
    for cycle in range(first, last + 1):
        for stream in streams:
            kind = int(rng.integers(0, kinds))
            if kind == 0:
                test.single(cycle, stream, time=test.now(cycle), valid=0)
            elif kind == 1 or kind > 3:
                test.single(cycle, stream, lag=test.regs["LATE_LIMIT"] + 1 + stream)
            else:
                test.single(cycle, stream, lag=LAG, **test.random_payload())


def short_read(test, cycle):
    """Read back the counters that change in the take cycle."""
    for name in ("CNT_TAKEN", "CNT_DROP_BUFFER", "CNT_DROP_DISABLED", "CNT_LATE", "SNAP_HELD",
                 "SNAP_NOW_LO"):
        cycle = test.read(cycle, name)
    cycle = test.read(cycle, model.PKG["REG_CNT_DROPPED_BASE"])
    return test.read(cycle, model.PKG["REG_CNT_STORED_BASE"] + 4 * (test.build.n_streams - 1))


def build(test):
    n = test.build.n_streams
    streams = list(range(n)) if n <= 16 else list(range(0, n, 3))
    cycle = test.start(POLICY=POLICY)

    # Snapshots while enabled, each in the middle of a burst
    for number in range(ROUNDS):
        access = test.write(cycle + 20, "CTRL", 3)
        burst(test, access - 3 - number, access + 3, streams)
        cycle = short_read(test, access) + 40

    # Disable with a snapshot while the ports take, then enable again with a snapshot
    access = test.write(cycle + 20, "CTRL", 2)
    burst(test, access - 2, access + 2, streams)
    cycle = short_read(test, access)
    access = test.write(cycle + 4, "CTRL", 3)
    burst(test, access - 2, access + 2, streams)
    cycle = short_read(test, access) + 40

    # Disable and enable again two cycles apart, before the drain ends
    access = test.write(cycle + 20, "CTRL", 0)
    again = test.write(access, "CTRL", 3)
    burst(test, access - 2, again + 2, streams)
    cycle = test.snapshot_at(again + 10) + 20

    # Snapshots on consecutive accesses
    first = test.write(cycle + 20, "CTRL", 3)
    last = first
    for _ in range(3):
        last = test.write(last, "CTRL", 3)
    burst(test, first - 1, last + 1, streams)
    cycle = test.snapshot_at(last + 300) + 20
    test.finish(cycle + 100)


def check(test, run):
    verdicts = run.verdicts()
    for verdict in ("disabled", "buffer", "late", "no_time", "stored"):
        assert verdicts.get(verdict, 0) > 0, verdicts
    snapshots = {a.snapshot for a in run.accesses if a.snapshot is not None}
    assert len(snapshots) >= ROUNDS + 6, len(snapshots)
