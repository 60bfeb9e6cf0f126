"""Configuration rules at their field widths, and the register map in every state."""

import thy_coin_model as model

SEED = 43
ONES = 0xFFFFFFFF
LEGAL = {"WINDOW": 256, "DELAY": 2048, "LATE_LIMIT": 262144, "LEAD": 4096, "TICK": 128,
         "POLICY": 0}


def settings(build):
    """Return the settings to try, each a dict of register values."""
    small_cap = (build.opener_depth - 2) * 0x10000
    tries = [
        # Carry the limit and opener sums out of 20 bits
        {"LATE_LIMIT": 0x80000, "LEAD": 0x80000},
        {"LATE_LIMIT": 0xFFFFF, "LEAD": 0x1},
        {"LATE_LIMIT": 0x7FFFF, "LEAD": 0},
        {"LATE_LIMIT": 0, "LEAD": 0x7FFFF},
        {"WINDOW": 0, "DELAY": 0xFFFFF},

        # Open the window fully, so WINDOW + 1 needs 17 bits
        {"WINDOW": 0xFFFF, "DELAY": 0x10000},
        {"WINDOW": 0xFFFF, "DELAY": 0xFFFF},
        {"WINDOW": 0xFFFF, "DELAY": 0xFFFFF},

        # Keep the low half of a 17-bit delay below the window
        {"WINDOW": 0x2000, "DELAY": 0x10100},
        {"WINDOW": 0, "DELAY": 1},

        # Write past the field widths
        {"TICK": 0x100},
        {"TICK": 0xFFFFFF01},
        {"POLICY": 0x7},
        {"POLICY": 0xFFFFFFFC},
    ]

    # Try the opener rule's edge with the widest window, where the product passes 2**20
    if small_cap < 0xFFFFF:
        tries.append({"WINDOW": 0xFFFF, "DELAY": small_cap})
        tries.append({"WINDOW": 0xFFFF, "DELAY": small_cap + 1})
    return tries


def read_only(test):
    """Return the read-only addresses that every state writes to."""
    n = test.build.n_streams
    pkg = model.PKG
    return [model.REG["ID"], model.REG["PARAM"], model.REG["CNT_TAKEN"],
            model.REG["CNT_DELAYED_RECORDS"], model.REG["SNAP_HELD"], model.REG["SNAP_NOW_HI"],
            pkg["REG_CNT_STORED_BASE"] + 4 * (n - 1), pkg["REG_CNT_DROPPED_BASE"] + 1]


def unmapped(test):
    n = test.build.n_streams
    pkg = model.PKG
    addresses = [0x038, 0x0AC, 0x3FC, 0x7F8]
    if n < 64:
        addresses += [pkg["REG_CNT_STORED_BASE"] + 4 * n, pkg["REG_ACCEPT_BASE"] + 8 * n + 4]
    return addresses


def sweep(test, cycle):
    """Write and read the read-only and unmapped registers, and write STATUS and every
    configuration register with each strobe pattern, in whatever state the block is in."""
    for address in read_only(test):
        cycle = test.write(cycle, address, ONES)
        cycle = test.read(cycle, address | 0x2)
    for address in unmapped(test):
        cycle = test.write(cycle, address, ONES)
        cycle = test.read(cycle, address)
    cycle = test.write(cycle, "STATUS", ONES & ~0x4)
    cycle = test.read(cycle, "CTRL")
    accept = model.PKG["REG_ACCEPT_BASE"]
    n = test.build.n_streams
    for name in model.CONFIG:
        cycle = test.write(cycle, name, 0)
        cycle = test.write(cycle, model.REG[name] | 0x3, ONES, 0x0)
        cycle = test.read(cycle, name)
    cycle = test.write(cycle, accept + 8 * (n - 1) + 4, 0)
    cycle = test.write(cycle, accept + 1, 0, 0x0)
    return test.read(cycle, accept)


def build(test):
    n = test.build.n_streams
    cycle = test.start()

    # Set SYNC_IGNORED while enabled, then sweep the map while enabled and idle
    test.sync(cycle + 2, ignored=True)
    cycle = test.read(cycle + 4, "STATUS")
    cycle = sweep(test, cycle)
    cycle = test.read(cycle, "STATUS")

    # Sweep it again while the drain holds two singles
    test.single(cycle + 2, 0, lag=1000)
    test.single(cycle + 3, n - 1, lag=990)
    cycle = test.disable(cycle + 10)
    cycle = test.read(cycle, "STATUS")
    cycle = sweep(test, cycle)
    cycle = test.write(cycle, "CTRL", 0x2)
    cycle = test.read(cycle, "CNT_TAKEN")
    cycle = test.read(cycle, "STATUS")

    # Try each setting once the block is idle, keeping the refused bits of earlier ones
    cycle = test.quiesce(cycle, enable=1)
    for setting in settings(test.build):
        cycle = test.configure(cycle, **LEGAL)
        cycle = test.configure(cycle, **setting)
        cycle = test.write(cycle, "CTRL", 0x101)
        cycle = test.read(cycle, "STATUS")
        cycle = test.read(cycle, "CTRL")
        cycle = test.write(cycle, "STATUS", ONES & ~0x4)
        cycle = test.read(cycle, "STATUS")
        cycle = test.write(cycle, "CTRL", 0x0, 0x1)

    # Clear SYNC_IGNORED while the refused bits stay, then let a legal enable clear them
    cycle = test.write(cycle, "STATUS", ONES)
    cycle = test.read(cycle, "STATUS")
    cycle = test.configure(cycle, **LEGAL)
    cycle = test.write(cycle, "CTRL", 0x1)
    cycle = test.read(cycle, "STATUS")

    # Send a pair at the restored setting
    time = test.now(cycle + 4) - 2000
    test.single(cycle + 4, 0, time=time)
    test.single(cycle + 5, n - 1, time=time + 30)
    test.finish(cycle + 20)


def check(test, run):
    status = model.REG["STATUS"]
    refused_bits = 0x1F00
    reads = [a for a in run.accesses if not a.write and a.addr == status]
    seen = 0
    for access in reads:
        if isinstance(access.expect, int):
            seen |= access.expect & refused_bits
    assert seen == refused_bits, f"refused bits seen {seen:04x}"
    kept = [a for a in reads if isinstance(a.expect, int) and a.expect & 0x4 and
            a.expect & refused_bits]
    assert kept, "no STATUS read with SYNC_IGNORED and a refused bit together"
    refused = [a for a in run.accesses if a.write and a.expect_err == 1]
    test.note(f"{len(refused)} writes answer pslverr, {len(run.accesses)} accesses")
