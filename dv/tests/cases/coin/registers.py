"""Register map."""

import thy_coin_model as model

SEED = 22
ONES = 0xFFFFFFFF


def build(test):
    n = test.build.n_streams
    pkg = model.PKG
    stored, dropped, accept = (pkg["REG_CNT_STORED_BASE"], pkg["REG_CNT_DROPPED_BASE"],
                               pkg["REG_ACCEPT_BASE"])
    at = 10

    # Reset values of every mapped register
    for name in ["ID", "PARAM", "CTRL", "STATUS"] + model.CONFIG:
        at = test.read(at, name)
    at = test.read_counters(at)
    for row in range(n):
        at = test.read(at, accept + 8 * row)
        at = test.read(at, accept + 8 * row + 4)

    # Unmapped addresses answer pslverr and read 0
    unmapped = [0x038, 0x03C, 0x0AC, 0x0FC, 0x100, 0x3FC, 0x600, 0x7FC, 0xFFC]
    if n < 64:
        unmapped += [stored + 4 * n, dropped + 4 * n, accept + 8 * n, accept + 8 * n + 4]
    for address in unmapped:
        at = test.read(at, address)
        at = test.write(at, address, ONES)

    # Read-only registers ignore writes without an error
    for address in (model.REG["ID"], model.REG["PARAM"], model.REG["CNT_TAKEN"],
                    model.REG["SNAP_NOW_LO"], stored, dropped + 4 * (n - 1)):
        at = test.write(at, address, ONES)
        at = test.read(at, address)

    # Byte strobes, field widths and the ignored address bits 1:0
    for strobe in (0x1, 0x2, 0xC, 0x0, 0xF):
        at = test.write(at, "WINDOW", 0xABCD1234, strobe)
        at = test.read(at, "WINDOW")
    for name in ("DELAY", "POLICY", "LATE_LIMIT", "LEAD", "TICK", "E_LOW", "E_HIGH", "SYNC_LO",
                 "SYNC_HI"):
        at = test.write(at, name, ONES)
        at = test.read(at, name)
    at = test.write(at, model.REG["WINDOW"] | 0x3, 0x55)
    at = test.read(at, model.REG["WINDOW"] | 0x1)

    # ACCEPT columns at and above N_STREAMS
    for row in (0, n - 1):
        at = test.write(at, accept + 8 * row, ONES)
        at = test.write(at, accept + 8 * row + 4, ONES)
        at = test.read(at, accept + 8 * row)
        at = test.read(at, accept + 8 * row + 4)
    at = test.write(at, accept + 8 * (n - 1), 0, 0x1)
    at = test.read(at, accept + 8 * (n - 1))
    at = test.write(at, accept, 0x0, 0xE)
    at = test.read(at, accept)

    # Back to a legal setting
    at = test.configure(at, WINDOW=256, DELAY=2048, POLICY=0, LATE_LIMIT=262144, LEAD=4096,
                        TICK=128, E_LOW=0, E_HIGH=0xFFFFF, SYNC_LO=0, SYNC_HI=0)
    test.single(at + 2, 0, time=0)

    # SNAPSHOT acts while disabled and reads 0
    at = test.write(at + 8, "CTRL", 0x2)
    at = test.read(at, "CTRL")
    at = test.read(at, "CNT_TAKEN")
    at = test.read(at, "CNT_DROP_DISABLED")
    at = test.read(at, "SNAP_NOW_LO")

    # Every CTRL bit set enables and snapshots
    at = test.write(at, "CTRL", ONES)
    at = test.read(at, "CTRL")
    at = test.read(at, "STATUS")

    # Configuration writes while enabled
    at = test.write(at, "WINDOW", 100)
    at = test.read(at, "WINDOW")
    at = test.write(at, accept, 0)
    at = test.read(at, accept)

    # Clear SYNC_IGNORED, which an ignored sync in the same cycle keeps
    test.sync(at + 2, ignored=True)
    at = test.read(at + 4, "STATUS")
    at = test.write(at, "STATUS", ONES & ~0x4)
    at = test.read(at, "STATUS")
    at = test.write(at, "STATUS", 0x4)
    test.sync(at, ignored=True)
    at = test.read(at, "STATUS")
    at = test.write(at, "STATUS", 0x4)
    at = test.read(at, "STATUS")

    # A pair, then the drain and the final snapshot with every per-stream count
    time = test.now(at + 10) - 100000
    test.single(at + 10, 0, time=time)
    test.single(at + 13, n - 1, time=time + 25)
    test.finish(at + 40)


def check(test, run):
    errors = [a for a in run.accesses if a.expect_err == 1]
    expected = 2 * (9 + (4 if test.build.n_streams < 64 else 0)) + 2
    assert len(errors) == expected, f"{len(errors)} pslverr, expected {expected}"
