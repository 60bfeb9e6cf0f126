"""Merge rate target."""

import thy_coin_model as model

SEED = 24
LATE_LIMIT = 4096
LAG = 2000
SINGLES = 12500
FIRST = 800
SPAN = 10400
TARGET = 0.95


def build(test):
    n = test.build.n_streams
    cycle = test.start(LATE_LIMIT=LATE_LIMIT, WINDOW=100, DELAY=150)

    # One single per cycle in all, every stream in turn, 128 LSB apart: lone groups, no records
    for number in range(SINGLES):
        at = cycle + number
        test.single(at, number % n, lag=LAG, **test.random_payload())

    # Two snapshots SPAN cycles apart in the steady state
    for at in (cycle + FIRST, cycle + FIRST + SPAN):
        after = test.write(at, "CTRL", 3)
        after = test.read(after, "CNT_MERGED")
        after = test.read(after, "SNAP_NOW_LO")
        test.read(after, "SNAP_NOW_HI")
    test.finish(cycle + SINGLES + 50)


def check(test, run):
    assert set(run.verdicts()) == {"stored"}, run.verdicts()


def measure(run, build):
    snapshots = [a for a in run.accesses if a.write and a.addr == model.REG["CTRL"]
                 and a.data == 3 and a.pslverr == 0]
    merged = [a for a in run.accesses if not a.write and a.addr == model.REG["CNT_MERGED"]]
    if len(snapshots) < 2 or len(merged) < 2:
        return ["FAIL merge rate: the two snapshots were not read back"]
    singles = merged[1].rdata - merged[0].rdata
    cycles = snapshots[1].cycle - snapshots[0].cycle
    rate = singles / cycles
    status = "PASS" if rate >= TARGET and singles >= 10000 else "FAIL"
    return [f"{status} merge rate {rate:.4f} singles per cycle over {singles} singles in "
            f"{cycles} cycles (target {TARGET} over 10000)"]
