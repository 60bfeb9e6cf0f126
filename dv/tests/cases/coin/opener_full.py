"""Opener FIFO at its figure, and a delayed window past the stamp wrap."""

SEED = 36
POLICY_ALL_PAIRS = 1
STAMP = 1 << 20


def openers(test, cycle, count, spacing, lag, partner_every):
    """Send ``count`` openers ``spacing`` LSB apart, some with a member in their delayed
    window, and return the cycle after the last."""
    n = test.build.n_streams
    delay, window = test.regs["DELAY"], test.regs["WINDOW"]
    tick = test.regs["TICK"]
    base = test.now(cycle) - lag
    singles = []
    for number in range(count):
        time = base + number * spacing
        singles.append((time, number % n, 7000 + number % 900))
        if number % partner_every == 0:
            singles.append((time + delay + (number * 7) % (window + 1), (number + 1) % n, 9000))

    # Take in time order, one a cycle, so no stream goes back in time
    last = cycle
    for time, stream, energy in sorted(singles):
        last = max(last + 1, test.cycle_at(time + lag, cycle))
        test.single(last, stream, time=time, energy=energy)
    return last + (test.regs["LATE_LIMIT"] - lag) // tick + 20


def build(test):
    build_ = test.build

    # Zero window with an opener every LSB, where the regions can hold the run
    cycle = test.start(POLICY=POLICY_ALL_PAIRS)
    if build_.n_streams * build_.stream_depth >= 200:
        delay = build_.largest_delay(0)
        cycle = test.reconfigure(cycle, WINDOW=0, DELAY=delay, TICK=1, LATE_LIMIT=2000,
                                 LEAD=100)
        cycle = openers(test, cycle, 3 * (delay + 1), 1, 1500, 5)

    # Window and delay near the stamp wrap, with DELAY + WINDOW past 2**20 where allowed
    window = 0xFFFF
    for candidate in range(0x4000, 0x10000, 0x400):
        if build_.largest_delay(candidate) >= STAMP - 1:
            window = candidate
            break
    delay = build_.largest_delay(window)
    cycle = test.reconfigure(cycle, WINDOW=window, DELAY=delay, TICK=255, LATE_LIMIT=40000,
                             LEAD=4096)
    count = 2 * (-(-(delay + window + 1) // (window + 1)) + 1)
    test.note(f"WINDOW {window}, DELAY {delay}, {count} openers")
    cycle = openers(test, cycle, count, window + 1, 30000, 3)
    test.finish(cycle)


def check(test, run):
    build_ = test.build
    peaks = []
    for session in run.sessions:
        if session.window > 0x1000 or session.window == 0:
            waiting = 0
            events = []
            for group in session.closed[1]:
                events.append((group.opener.u, 1))
                events.append((group.close, -1))
            peak = 0
            for _, step in sorted(events):
                waiting += step
                peak = max(peak, waiting)
            peaks.append(peak)
    test.note(f"openers waiting at once: {peaks}, OPENER_DEPTH {build_.opener_depth}")
    delayed = [g for s in run.sessions for g in s.closed[1] if g.size == 2]
    assert len(delayed) >= 10, len(delayed)
