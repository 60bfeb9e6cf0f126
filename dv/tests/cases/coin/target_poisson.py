"""Poisson rate target."""

import source

SEED = 25
MICROSECONDS = 365
POLICY_HIGHEST = 2


def build(test):
    n = test.build.n_streams
    ring = source.Ring(modules=n)
    cycle = test.start(POLICY=POLICY_HIGHEST) + 20
    duration = MICROSECONDS * 1e6
    singles = source.simulate(ring, test.rng, duration)
    arrival = source.deliver(singles, ring, test.rng)
    base = test.now(cycle)
    for index in range(len(singles)):
        test.single(cycle + int(arrival[index]), int(singles.module[index]),
                    time=base + int(singles.time[index]), energy=int(singles.energy[index]),
                    pos_x=int(singles.pos_x[index]), pos_y=int(singles.pos_y[index]),
                    doi=int(singles.doi[index]))
    test.note(source.describe(singles, ring, duration))
    test.finish(cycle + int(arrival.max()) + 20, limit=20000)


def check(test, run):
    assert len(test.streams) >= 20000, f"{len(test.streams)} singles"
    assert set(run.verdicts()) == {"stored"}, run.verdicts()


def measure(run, build):
    verdicts = run.verdicts()
    lost = sum(count for verdict, count in verdicts.items() if verdict != "stored")
    records = run.matched
    bounded = run.checked_bounds
    status = "PASS" if lost == 0 and len(run.singles) >= 20000 and bounded == records else "FAIL"
    return [f"{status} poisson: {len(run.singles)} singles, {lost} late or lost, {records} "
            f"records, {bounded} within the latency bound (worst margin {run.worst_margin})"]
