"""Last accepted times kept or forgotten by each kind of write."""

import thy_coin_model as model

SEED = 46
LEAD = 200000
FILL_LAG = 20000
BELOW = 1000
PROBE_ENERGY = 5000
FAR_ENERGY = 9000
ROUNDS = ("none", "others", "lead_no_strobe", "tick_high_byte", "late_limit")
FORGETTING = ("lead_no_strobe", "tick_high_byte", "late_limit")


def fill(test, cycle, stream):
    """Fill the stream's region while the last stream is silent, so nothing can leave it."""
    for _ in range(test.build.stream_depth):
        test.single(cycle, stream, lag=FILL_LAG)
        cycle += 2
    return cycle


def probe(test, cycle, highs, number):
    """Offer a single just below each stream's last accepted time."""
    for stream, high in highs.items():
        test.single(cycle, stream, time=high - BELOW, energy=PROBE_ENERGY + number)
        cycle += 2
    return cycle


def act(test, cycle, kind):
    """Make the write of the round once the block is idle, return its last access."""
    accept = model.PKG["REG_ACCEPT_BASE"]
    regs = test.regs
    if kind == "others":
        cycle = test.configure(cycle, WINDOW=regs["WINDOW"], DELAY=regs["DELAY"],
                               POLICY=regs["POLICY"], E_LOW=regs["E_LOW"],
                               E_HIGH=regs["E_HIGH"], SYNC_LO=0x1234, SYNC_HI=0x56)
        return test.accept_row(cycle, 0, (1 << test.build.n_streams) - 1)
    if kind == "lead_no_strobe":
        return test.write(cycle, model.REG["LEAD"], 0, 0x0)
    if kind == "tick_high_byte":
        return test.write(cycle, model.REG["TICK"], 0x0000FF00 | regs["TICK"], 0x2)
    if kind == "late_limit":
        return test.write(cycle, "LATE_LIMIT", regs["LATE_LIMIT"])
    return cycle


def build(test):
    n = test.build.n_streams
    filled = [0, 1] if n >= 3 else [0]
    cycle = test.start(LEAD=LEAD)

    for number, kind in enumerate(ROUNDS):
        # Raise each filled stream's last time with a single its full region drops
        highs = {}
        for stream in filled:
            cycle = fill(test, cycle, stream)
            highs[stream] = test.single(cycle, stream, lag=-LEAD, energy=FAR_ENERGY)
            cycle += 4

        # Show that refused writes and an ignored sync forget nothing
        if kind == "none":
            cycle = test.write(cycle, "LEAD", LEAD)
            test.sync(cycle + 2, ignored=True)
            cycle = test.write(cycle + 4, "CTRL", 0x3)
            cycle = probe(test, cycle + 2, highs, 10)

        # Disable, try a refused TICK write while the drain holds the regions, wait for IDLE
        access = test.disable(cycle + 2)
        if kind == "none":
            access = test.write(access, "TICK", test.regs["TICK"])
        after = test.quiesce(access, enable=1)

        # Make the round's write and probe below the last times
        after = act(test, after, kind)
        cycle = test.enable(after) + 2
        cycle = probe(test, cycle, highs, number)

        # Read the verdicts back once every probe has been checked
        access = test.write(cycle + test.build.p_wait + 4, "CTRL", 0x3)
        for name in ("CNT_ORDER", "CNT_DROP_REGION", "CNT_TAKEN"):
            access = test.read(access, name)
        cycle = access + 20
    test.finish(cycle)


def check(test, run):
    filled = 2 if test.build.n_streams >= 3 else 1
    far = [s.verdict for s in run.singles if s.payload.energy == FAR_ENERGY]
    assert far == ["region"] * (len(ROUNDS) * filled), far
    for number, kind in enumerate(ROUNDS):
        probes = [s.verdict for s in run.singles if s.payload.energy == PROBE_ENERGY + number]
        wanted = "stored" if kind in FORGETTING else "order"
        assert probes == [wanted] * filled, (kind, probes)
    early = [s.verdict for s in run.singles if s.payload.energy == PROBE_ENERGY + 10]
    assert early == ["order"] * filled, early
