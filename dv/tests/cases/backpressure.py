"""Deterministic sink stalls with predicted record cycles."""

SEED = 106


def build(test):
    test.sink(0, 1)
    frames = test.light_frames(60)
    cycles = test.poisson_cycles(len(frames), 260, 20)
    for cycle, frame in zip(cycles, frames):
        test.send(cycle, frame)

    # Alternate the sink between ready and stalled
    level = 1
    cycle = 300
    stalls = []
    while cycle < cycles[-1] + 1000:
        length = int(test.rng.integers(50, 601))
        level ^= 1
        test.sink(cycle, level)
        if level == 0:
            stalls.append((cycle, cycle + length))
        cycle += length
    test.sink(cycle, 1)
    test.end(cycle + 600)

    # Make sure one re-centered pass runs while the sink is stalled
    run = test.predict()
    if not stalled_passes(test, run):
        event = next(event for event in run.records if event.search.recentered)
        test.sink(event.decision + 1, 0)
        test.sink(event.final + 50, 1)
        stalls.append((event.decision + 1, event.final + 50))
        run = test.predict()

    # Read the status in long stalls and take a counter snapshot in the longest one
    longest = max(stalls, key=lambda stall: stall[1] - stall[0])
    for start, stop in sorted(stalls):
        if stop - start > 400:
            test.stable_read(run, start + 300, "STATUS")
        if (start, stop) != longest:
            continue
        for access in range(max(start + 100, test.apb_done + 2), stop):
            if run.stable(access, 6):
                test.apb_write(access - 1, "CTRL", 0x9)
                for name in ("CNT_ACCEPTED", "CNT_OUTPUT", "CNT_RECENTERED", "SNAP_IN_FLIGHT"):
                    test.apb_read(access + 2, name)
                break


def sink_level(test, cycle):
    changes = sorted((c for c in test.commands if c.kind == "SINK"), key=lambda c: c.cycle)
    level = 1
    for command in changes:
        if command.cycle <= cycle:
            level = command.args[0]
    return level


def stalled_passes(test, run):
    """Return the number of re-centered passes that start while the sink is stalled."""
    return sum(1 for event in run.records
               if event.search.recentered and sink_level(test, event.decision + 1) == 0)


def check(test, run):
    count = stalled_passes(test, run)
    if count == 0:
        raise AssertionError("no re-centered pass ran during a stall")
    test.note(f"{count} re-centered passes started while the sink was stalled")
