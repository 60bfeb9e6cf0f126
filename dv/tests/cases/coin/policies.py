"""Multiples policies and refused pairs."""

SEED = 10
LAG = 250000
POLICIES = (0, 1, 2)


def send_multiples(test, cycle):
    n = test.build.n_streams
    delay = test.regs["DELAY"]
    streams = [s % n for s in range(5)]

    # Prompt multiples of three and four, with an energy tie for the highest two
    for energies in ([7000, 9000, 9000], [6000, 8500, 9500, 8500]):
        time = test.now(cycle) - LAG
        for member, energy in enumerate(energies):
            test.single(cycle + 3 * member, streams[member], time=time + 40 * member,
                        energy=energy, pos_x=member)
        cycle += 60

    # An opener whose delayed window holds a true pair
    time = test.now(cycle) - LAG
    test.single(cycle, streams[0], time=time, energy=8000)
    test.single(cycle + 20, streams[1], time=time + delay + 50, energy=8200)
    test.single(cycle + 23, streams[2], time=time + delay + 52, energy=8300)
    cycle += 80

    # A delayed multiple of three members with an energy tie, and a refused delayed pair
    time = test.now(cycle) - LAG
    test.single(cycle, streams[3], time=time, energy=8000)
    for member, energy in enumerate([7000, 9100, 9100]):
        test.single(cycle + 18 + 3 * member, streams[member], time=time + delay + 10 * member,
                    energy=energy)
    cycle += 80
    time = test.now(cycle) - LAG
    test.single(cycle, 0, time=time)
    test.single(cycle + 20, 1 % n, time=time + delay + 5)
    return cycle + 80


def build(test):
    n = test.build.n_streams

    # Refuse (0, 1) and (1, 3), or with few streams the same-module pairs (0, 0) and (1, 1)
    everything = (1 << n) - 1
    if n >= 4:
        test.accept_row(10, 0, everything & ~0b10)
        test.accept_row(10, 1, everything & ~0b1000)
    else:
        test.accept_row(10, 0, everything & ~0b1)
        test.accept_row(10, 1, everything & ~0b10)
    cycle = test.start()
    for policy in POLICIES:
        cycle = test.reconfigure(cycle, POLICY=policy)
        cycle = send_multiples(test, cycle)
    test.finish(cycle + 50)


def check(test, run):
    for record in run.records[1]:
        assert record.pair[0] is record.group.opener, "a delayed record without its opener"
    assert any(group.refused for session in run.sessions for group in session.groups)
