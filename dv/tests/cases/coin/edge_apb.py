"""APB accesses with every pprot value and accesses cut by reset."""

import thy_coin_model as model

SEED = 52
ONES = 0xFFFFFFFF
UNMAPPED_READ = 0x038
UNMAPPED_WRITE = 0xFFC
OLD_WINDOW = 0x77
NEW_WINDOW = 0x155
LAG = 100000
POLL_LIMIT = 100

# Access cut by each reset: reset mode, setup cycle from the reset's start
# ("last" is its last cycle), reset length and what the access does
SCENARIOS = [
    ("hold", -1, 3, "enable"),
    ("early", -1, 3, "read"),
    ("restart", -1, 3, "write"),
    ("hold", 0, 3, "read"),
    ("early", 0, 3, "enable"),
    ("early", "last", 3, "write"),
    ("hold", "last", 3, "poll"),
    ("hold", -1, 1, "enable"),
    ("early", 0, 1, "read"),
    ("hold", 0, 1, "write"),
    ("restart", -1, 1, "poll"),
    ("early", -1, 2, "enable"),
]


def mark(test, prot, mode="restart"):
    """Give the access queued last its pprot and reset mode."""
    test.apb_options[len(test.commands)] = (prot, mode)


def sweep_disabled(test, at, prot):
    """Run one round of accesses with ``prot`` while disabled and idle, return the next cycle."""
    n = test.build.n_streams
    row = model.PKG["REG_ACCEPT_BASE"] + 8 * (prot % n)
    steps = [
        ("W", "WINDOW", 0x100 + 0x11 * prot),
        ("R", "WINDOW"),
        ("R", "ID"),
        ("R", UNMAPPED_READ),
        ("W", UNMAPPED_WRITE, ONES),
        ("W", "PARAM", ONES),
        ("R", "PARAM"),
        ("W", row, 0x5A5A5A5A >> prot),
        ("R", row),
        ("W", row, ONES),
        ("R", row),
        ("W", "STATUS", 0x4),
        ("R", "STATUS"),
    ]
    for step in steps:
        if step[0] == "W":
            at = test.write(at, step[1], step[2])
        else:
            at = test.read(at, step[1])
        mark(test, prot)
    return at + 1


def sweep_enabled(test, at, prot):
    """Run one round of accesses with ``prot`` while enabled, return the next cycle."""
    at = test.write(at, "WINDOW", 0x99)
    mark(test, prot)
    at = test.read(at + 1, "WINDOW")
    mark(test, prot)
    at = test.write(at + 1, "CTRL", 3)
    mark(test, prot)
    at = test.read(at + 1, "SNAP_NOW_LO")
    mark(test, prot)
    at = test.read(at + 1, "CTRL")
    mark(test, prot)
    return at + 1


def refuse(test, at, prot):
    """Fail the DELAY rule with ``prot``, read the flag and restore DELAY."""
    at = test.write(at, "DELAY", 0)
    mark(test, prot)
    at = test.write(at + 1, "CTRL", 1)
    mark(test, prot)
    at = test.read(at + 1, "STATUS")
    mark(test, prot)
    at = test.write(at + 1, "DELAY", test.regs["DELAY"])
    mark(test, prot)
    return at + 1


def cut(test, at, number, mode, offset, length, kind):
    """Run one access into a reset and the accesses that show its effect, return the next
    cycle."""
    prot = number % 8

    # Disable, and for a read give WINDOW a value the reset must clear
    done = test.write(at, "CTRL", 0)
    mark(test, (prot + 3) % 8)
    if kind == "read":
        done = test.write(done + 1, "WINDOW", OLD_WINDOW)
        mark(test, (prot + 5) % 8)

    # Queue the access and the reset it meets
    start = done + 3
    setup = start + (length - 1 if offset == "last" else offset)
    if kind == "enable":
        test.write(setup, "CTRL", 1)
    elif kind == "read":
        test.read(setup, "WINDOW")
    elif kind == "write":
        test.write(setup, "WINDOW", NEW_WINDOW)
    else:
        test.poll(setup, "STATUS", 1, 1, POLL_LIMIT)
    mark(test, prot, mode)
    test.reset(start, length)
    done = start + length + 1
    test.expected[len(test.commands)] = done

    # Read back what the access did, a sync in its cycle must be taken
    if kind == "enable":
        test.sync(done)
    after = [("R", "STATUS")]
    if kind == "enable":
        after += [("W", "CTRL", 3), ("R", "SNAP_NOW_LO"), ("R", "CTRL")]
    elif kind == "read":
        after += [("R", "WINDOW")]
    elif kind == "write":
        after += [("R", "WINDOW"), ("W", "CTRL", 1), ("R", "STATUS")]
    for step in after:
        if step[0] == "W":
            done = test.write(done + 1, step[1], step[2])
        else:
            done = test.read(done + 1, step[1])
        mark(test, (prot + 1) % 8)
    return done + 4


def pairs(test, cycle, count):
    """Send pairs close enough to merge soon, return the cycle after them."""
    n = test.build.n_streams
    for step in range(count):
        time = test.now(cycle) - LAG
        test.single(cycle, step % n, time=time, **test.random_payload())
        test.single(cycle + 2, (step + 1) % n, time=time + 40, **test.random_payload())
        cycle += 40
    return cycle


def build(test):
    test.apb_options = {}
    test.expected = {}

    # Read ID with setup phases through the power-on reset
    test.read(0, "ID")
    mark(test, 7, "early")
    test.expected[1] = sum(test.resets[0]) + 1

    # Every pprot value while disabled, then refused enables
    at = 12
    for prot in range(8):
        at = sweep_disabled(test, at, prot)
    at = test.configure(at, WINDOW=test.regs["WINDOW"]) + 1
    mark(test, 2)
    for prot in (1, 6):
        at = refuse(test, at, prot)

    # Every pprot value while enabled
    at = test.enable(at) + 1
    mark(test, 4)
    for prot in range(8):
        at = sweep_enabled(test, at, prot)

    # Accesses that meet a reset
    for number, (mode, offset, length, kind) in enumerate(SCENARIOS):
        at = cut(test, at, number, mode, offset, length, kind)

    # Traffic with a snapshot read back at every pprot value
    at = test.disable(at) + 1
    cycle = test.start(at + 1, WINDOW=test.regs["WINDOW"])
    cycle = pairs(test, cycle, 5)
    at = test.write(cycle, "CTRL", 3)
    for name in ("CNT_TAKEN", "CNT_MERGED", "CNT_PAIRS", "SNAP_HELD", "SNAP_NOW_LO", "CNT_LONE",
                 "CNT_DROP_DISABLED", "SNAP_OPEN_MEMBERS"):
        at = test.read(at + 1, name)
    cycle = pairs(test, at + 10, 3)
    test.finish(cycle + 20)

    # List every access, the unmarked ones with pprot cycling
    lines = ["# access pprot mode"]
    for number in range(1, len(test.commands) + 1):
        prot, mode = test.apb_options.get(number, (number % 8, "restart"))
        lines.append(f"{number} {prot:x} {mode}")
    test.extra_files = {"apb_drive.txt": lines}


def check(test, run):
    seen = {access.line: access.cycle for access in run.trace.apb.log}
    for number, cycle in test.expected.items():
        assert seen.get(number) == cycle, (f"access {number} predicted at {seen.get(number)}, "
                                           f"wanted {cycle}")
    errors = [a for a in run.accesses if a.expect_err == 1]
    assert len(errors) == 2 * 8 + 2 + 8, f"{len(errors)} pslverr"
    prots = {prot for prot, _ in test.apb_options.values()}
    assert prots == set(range(8)), prots
    test.note(f"{len(test.expected)} accesses into a reset, {len(errors)} answered with pslverr")


def measure(run, build):
    spans = run.resets.spans
    late = []
    for start, end in spans:
        after = [access.cycle for access in run.accesses if access.cycle > end]
        if not after or min(after) != end + 2:
            late.append(f"{start}-{end}: {min(after) if after else 'none'}")
    if len(spans) != len(SCENARIOS) + 1:
        return [f"FAIL apb: {len(spans)} resets, the case drives {len(SCENARIOS) + 1}"]
    if late:
        return [f"FAIL apb: access after reset not taken in its second cycle out of reset at "
                f"{', '.join(late)}"]
    return [f"PASS apb: {len(spans)} resets, the access offered into each completed in the "
            "second cycle out of reset"]
