"""Syncs meeting CTRL and configuration writes."""

SEED = 37
LAG = 200000
MASK32 = (1 << 32) - 1


def traffic(test, cycle, count=6):
    """Send pairs on the planned time base and return the next free cycle."""
    n = test.build.n_streams
    for step in range(count):
        time = test.now(cycle) - LAG
        test.single(cycle, step % n, time=time, **test.random_payload())
        test.single(cycle + 2, (step + 1) % n, time=time + 30, **test.random_payload())
        cycle += 30 * max(1, 8 // n)
    return cycle


def now_read(test, cycle, enable):
    """Snapshot and read back the time."""
    access = test.write(cycle, "CTRL", enable | 2)
    access = test.read(access, "SNAP_NOW_LO")
    return test.read(access, "SNAP_NOW_HI")


def load(test, cycle, value):
    """Write SYNC_LO and SYNC_HI, return the last access."""
    return test.configure(cycle, SYNC_LO=value & MASK32, SYNC_HI=value >> 32)


def build(test):
    cycle = test.start()
    cycle = traffic(test, cycle)

    # Sync in the cycle of the disabling write, ignored because ENABLE is still 1
    after = test.quiesce(cycle, enable=1)
    access = test.disable(after)
    test.sync(access, ignored=True)
    after = test.read(access, "STATUS")
    after = test.write(after, "STATUS", 0x4)

    # Sync in the cycle after the disabling write, taken with nothing held
    after = load(test, after, 0x12_3456_0000)
    access = test.enable(after)
    access = test.disable(access + 40)
    test.sync(access + 1, 0x12_3456_0000)
    after = now_read(test, access + 2, 0)
    after = test.read(after, "STATUS")

    # Two syncs on consecutive cycles both load the same value
    test.sync(after + 4, 0x12_3456_0000)
    test.sync(after + 5, 0x12_3456_0000)
    after = now_read(test, after + 5, 0)

    # Sync in the cycle of a SYNC_LO write loads the old value
    after = load(test, after, 0x00_7000_0000)
    access = test.write(after + 2, "SYNC_LO", 0x0800_0000)
    test.sync(access, 0x00_7000_0000)
    test.regs["SYNC_LO"] = 0x0800_0000
    after = now_read(test, access, 0)

    # Sync in the cycles of a LATE_LIMIT write and a LEAD write, where both act
    access = test.write(after + 2, "LATE_LIMIT", 250000)
    test.regs["LATE_LIMIT"] = 250000
    test.sync(access)
    access = test.write(access, "LEAD", 5000)
    test.regs["LEAD"] = 5000
    test.sync(access)
    cycle = test.enable(access) + 2
    cycle = traffic(test, cycle)

    # Disable while singles are held, so a sync and a configuration write both fail
    test.single(cycle, 0, lag=LAG)
    access = test.disable(cycle)
    test.sync(access + 1, ignored=True)
    after = test.write(access, "WINDOW", 300)
    after = test.read(after, "STATUS")
    after = test.write(after, "STATUS", 0x4)

    # After the drain, the sync meets the enabling write and a backwards jump follows
    after = test.quiesce(after + 10, enable=1)
    value = (test.now(after) - 3 * LAG) & ((1 << 40) - 1)
    after = load(test, after, value)
    access = test.enable(after + 3)
    test.sync(access, value)
    cycle = traffic(test, access + 2)
    test.finish(cycle)


def check(test, run):
    ignored = [a for a in run.accesses if not a.write and a.addr == 0x00C]
    assert len(ignored) >= 3, len(ignored)
    verdicts = run.verdicts()
    assert set(verdicts) == {"stored"}, verdicts
    errors = [a for a in run.accesses if a.write and a.expect_err == 1]
    assert len(errors) == 1, len(errors)
