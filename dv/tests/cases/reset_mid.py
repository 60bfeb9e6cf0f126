"""Resets in mid-frame, in mid-search and with records waiting."""

SEED = 110
SPACING = 300


def reenable(test, cycle, peak):
    """Write the configuration again from ``cycle``, return the first and the APPLY access."""
    first = test.apb_write(cycle, "CFG_K", 1)
    return first, test.apply(first, e_low=peak // 3, e_high=peak * 2)


def build(test):
    params = test.params
    peak = test.photopeak()
    test.configure(kcode=1, e_low=peak // 3, e_high=peak * 2)
    test.sink(0, 1)
    frames = iter(test.light_frames(60))
    cycle = 20
    for _ in range(4):
        test.send(cycle, next(frames))
        cycle += SPACING

    # Reset six beats into a frame while the previous event searches
    test.send(cycle - 140, next(frames))
    start = cycle
    test.send(start, next(frames))
    test.reset(start + 6, 5)
    after = start + 6 + 5
    first, access = reenable(test, after, peak)
    if first != after + 1:
        raise AssertionError("APB write offered in the first cycle after reset not taken next")
    cycle = access + 2 + 40
    for _ in range(4):
        test.send(cycle, next(frames))
        cycle += SPACING

    # Reset with records waiting on a stalled sink and one event in its pass
    test.sink(cycle, 0)
    for _ in range(3):
        test.send(cycle, next(frames))
        cycle += SPACING
    stall_end = cycle - SPACING + 150
    test.reset(stall_end, 3)
    test.sink(stall_end + 1, 1)
    _, access = reenable(test, stall_end + 3, peak)
    cycle = access + 2 + 40
    for _ in range(3):
        test.send(cycle, next(frames))
        cycle += SPACING

    # Offer a first beat in the first cycle after a reset, while still disabled
    test.reset(cycle, 4)
    test.send(cycle + 4, next(frames))
    _, access = reenable(test, cycle + 4 + params.beats + 20, peak)
    cycle = access + 2 + 20
    for _ in range(4):
        test.send(cycle, next(frames))
        cycle += SPACING
    test.end(cycle + 300)


def check(test, run):
    outcomes = [frame.outcome for frame in run.frames]
    lost = outcomes.count("lost in reset")
    cut = [frame for frame in run.frames if frame.outcome == "lost in reset" and frame.launch]
    if len(cut) < 3 or "order (orphan)" not in outcomes or "dropped disabled" not in outcomes:
        raise AssertionError(f"resets did not cut what the case intends: {outcomes}")
    expected = {"CNT_ACCEPTED": 5, "CNT_DROP_DISABLED": 1, "CNT_OUTPUT": 4}
    for name, value in expected.items():
        if run.counters[name] != value:
            raise AssertionError(f"{name} is {run.counters[name]} after the last reset")
    test.note(f"{lost} frames lost in resets")
