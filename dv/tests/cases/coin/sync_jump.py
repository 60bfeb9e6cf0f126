"""Sync jumps and a raised LATE_LIMIT."""

SEED = 11
LAG = 150000
HALF = 1 << 39
MASK40 = (1 << 40) - 1


def traffic(test, cycle, count=12):
    n = test.build.n_streams
    for step in range(count):
        time = test.now(cycle) - LAG
        test.single(cycle, step % n, time=time, **test.random_payload())
        test.single(cycle + 3, (step + 1) % n, time=time + 60, **test.random_payload())
        cycle += 40 * max(1, 8 // n)
    return cycle


def build(test):
    cycle = test.start()
    cycle = traffic(test, cycle)

    # An ignored sync while enabled, cleared again through STATUS
    test.sync(cycle, ignored=True)
    test.read(cycle + 2, "STATUS")
    test.write(cycle + 2, "STATUS", 0x4)
    test.read(cycle + 2, "STATUS")
    cycle += 20

    # Forwards past 2**39
    cycle = test.resync(cycle, (test.now(cycle) + HALF + 12345) & MASK40)
    cycle = traffic(test, cycle)

    # Backwards past 2**39, the sync in the same cycle as the enabling write
    after = test.quiesce(cycle)
    value = (test.now(after) - HALF - 777) & MASK40
    after = test.configure(after, SYNC_LO=value & 0xFFFFFFFF, SYNC_HI=value >> 32)
    access = test.enable(after + 5)
    test.sync(access, value)
    cycle = traffic(test, access + 2)

    # Backwards by less than 2**39, with no time register written near the sync
    cycle = test.resync(cycle, (test.now(cycle) - 5000000) & MASK40)
    cycle = traffic(test, cycle)

    # A TICK write and a sync in one cycle, then a raised LATE_LIMIT
    after = test.quiesce(cycle)
    access = test.write(after, "TICK", 100)
    test.regs["TICK"] = 100
    test.sync(access, (test.regs["SYNC_HI"] << 32) | test.regs["SYNC_LO"])
    cycle = test.enable(access + 5) + 2
    cycle = traffic(test, cycle, 6)
    last = test.now(cycle) - LAG
    cycle = test.reconfigure(cycle, LATE_LIMIT=500000)
    n = test.build.n_streams
    for step in range(n):
        test.single(cycle + 3 * step, step, time=last - 1000 + step)
    test.finish(cycle + 3 * n + 50)


def check(test, run):
    verdicts = run.verdicts()
    assert set(verdicts) == {"stored"}, verdicts
