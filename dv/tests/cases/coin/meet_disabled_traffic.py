"""Control while disabled ports take singles, and byte strobes on CTRL and STATUS."""

SEED = 39
LAG = 259000


def flood(test, first, last, streams, valid=0):
    """Offer a single on each of ``streams`` in every cycle from ``first`` to ``last``."""
    step = 1 if test.build.n_streams > 4 or not valid else 3
    for cycle in range(first, last + 1, step):
        for stream in streams:
            if valid:
                test.single(cycle, stream, lag=LAG - (cycle % 7), **test.random_payload())
            else:
                test.single(cycle, stream, time=test.now(cycle), valid=0)


def build(test):
    n = test.build.n_streams
    everyone = list(range(n))
    cycle = test.start()
    after = test.quiesce(cycle + 20)
    start = after

    # IDLE, configuration writes and syncs are undisturbed by singles dropped at the port
    after = test.read(after, "STATUS")
    after = test.configure(after, WINDOW=200, SYNC_LO=0x4000_0000, SYNC_HI=0x3)
    test.sync(after + 1, 0x3_4000_0000)
    after = test.read(after + 2, "STATUS")
    test.sync(after, 0x3_4000_0000)
    after = test.write(after, "CTRL", 0x2)
    after = test.read(after, "SNAP_NOW_LO")
    after = test.read(after, "CNT_DROP_DISABLED")

    # CTRL and STATUS writes without byte 0 change nothing, even where the rules fail
    after = test.configure(after, TICK=0)
    after = test.write(after, "CTRL", 0x3, strb=0xE)
    after = test.read(after, "STATUS")
    after = test.read(after, "CTRL")
    after = test.write(after, "CTRL", 0x1, strb=0x1)
    after = test.read(after, "STATUS")

    # A second refusal for another rule keeps the first rule's bit
    after = test.configure(after, TICK=128, POLICY=3)
    after = test.write(after, "CTRL", 0x1)
    after = test.read(after, "STATUS")
    after = test.write(after, "CTRL", 0x0)
    after = test.read(after, "STATUS")
    after = test.configure(after, POLICY=0)
    flood(test, start, after, everyone)

    # An ignored sync while enabled, then clears with and without byte 0
    after = test.write(after, "CTRL", 0x1)
    test.sync(after + 1, ignored=True)
    after = test.write(after + 2, "CTRL", 0x0)
    after = test.write(after, "STATUS", 0x4, strb=0xE)
    after = test.read(after, "STATUS")
    after = test.write(after, "STATUS", 0x4, strb=0x1)
    after = test.read(after, "STATUS")

    # Enable in the middle of a flood, with only two streams sending kept singles
    access = test.write(after + 40, "CTRL", 0x1)
    flood(test, access - 6, access + 8, everyone[2:])
    flood(test, access - 6, access + 8, everyone[:2], valid=1)
    cycle = access + 40

    # Disable in the middle of a flood
    access = test.write(cycle, "CTRL", 0x0)
    flood(test, access - 4, access + 4, everyone[:2], valid=1)
    test.finish(access + 20)


def check(test, run):
    errors = [a for a in run.accesses if a.write and a.expect_err == 1]
    assert len(errors) == 2, [hex(a.addr) for a in errors]
    syncs = [s for s in test.syncs]
    assert len(syncs) == 3, syncs
    verdicts = run.verdicts()
    assert verdicts.get("disabled", 0) > 50 and verdicts.get("stored", 0) > 0, verdicts
