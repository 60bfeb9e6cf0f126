"""Snapshots under traffic."""

import source

SEED = 15


def build(test):
    n = test.build.n_streams
    ring = source.Ring(modules=n)
    cycle = test.start()
    start = cycle + 200

    # Source-model traffic over about 16,000 cycles
    duration = 16000 * source.CYCLE_PS
    singles = source.simulate(ring, test.rng, duration)
    arrival = source.deliver(singles, ring, test.rng)
    base = test.now(start)
    for index in range(len(singles)):
        test.single(start + int(arrival[index]), int(singles.module[index]),
                    time=base + int(singles.time[index]), energy=int(singles.energy[index]),
                    pos_x=int(singles.pos_x[index]), pos_y=int(singles.pos_y[index]),
                    doi=int(singles.doi[index]))
    test.note(source.describe(singles, ring, duration))

    # A snapshot every 2,000 cycles, read back in full
    for at in range(start + 1500, start + 17000, 2000):
        test.snapshot_at(at, enable=1)
    test.finish(start + 18000)


def check(test, run):
    snapshots = {a.snapshot for a in run.accesses if not a.write and a.snapshot is not None}
    assert len(snapshots) >= 8, f"{len(snapshots)} snapshots read"
