"""Random source traffic with sink stalls."""

import numpy as np

import source

SEED = 23
CYCLES = 14000


def send(test, start, cycles):
    n = test.build.n_streams
    ring = source.Ring(modules=n)
    duration = cycles * source.CYCLE_PS
    singles = source.simulate(ring, test.rng, duration)
    arrival = source.deliver(singles, ring, test.rng)
    base = test.now(start)
    for index in range(len(singles)):
        test.single(start + int(arrival[index]), int(singles.module[index]),
                    time=base + int(singles.time[index]), energy=int(singles.energy[index]),
                    pos_x=int(singles.pos_x[index]), pos_y=int(singles.pos_y[index]),
                    doi=int(singles.doi[index]))
    test.note(source.describe(singles, ring, duration))
    return start + int(arrival.max()) + 10 if len(singles) else start


def stalls(test, start, end):
    rng = test.rng
    cycle = start + int(rng.integers(200, 800))
    while cycle < end:
        length = int(rng.integers(20, 400))
        test.sink(cycle, 0)
        test.sink(cycle + length, 1)
        cycle += length + int(rng.integers(200, 1200))


def build(test):
    n = test.build.n_streams
    rng = test.rng
    everything = (1 << n) - 1
    for row in range(n):
        refused = sum(1 << column for column in range(n) if rng.uniform() < 0.2)
        if row == 0 and n <= 3:
            refused |= 0b10
        test.accept_row(10, row, everything & ~refused)
    cycle = test.start(POLICY=1) + 100
    end = send(test, cycle, CYCLES // 2)
    stalls(test, cycle, end)
    cycle = test.reconfigure(end + 50, POLICY=2)
    end = send(test, cycle, CYCLES // 2)
    stalls(test, cycle, end)
    test.finish(end + 50, limit=40000)


def check(test, run):
    assert run.verdicts().get("stored", 0) > 0.9 * len(test.streams), run.verdicts()
    refused = sum(g.refused for s in run.sessions for g in s.groups)
    assert refused > 0, "no refused pair"
    if test.build.n_streams >= 8:
        assert np.any([not r.applicable for k in (0, 1) for r in run.records[k]]), \
            "no record behind a stall"
