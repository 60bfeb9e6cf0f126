"""Drop rate under Poisson arrivals at 1.2 million events per second."""

SEED = 142
LONG = True
EVENTS = 50000
MEAN_GAP = 320
DROP_LIMIT = 0.001
DROP_COUNTERS = ("CNT_DROP_FULL", "CNT_DROP_LOAD", "CNT_DROP_DISABLED")


def build(test):
    # Leave the energy window open so that every frame needs a search
    test.configure(kcode=4)
    test.sink(0, 1)

    # Send line-rate frames at exponential gaps
    frames = test.light_frames(EVENTS)
    cycles = test.poisson_cycles(EVENTS, MEAN_GAP, 20)
    test.arrivals = cycles
    for number, (cycle, frame) in enumerate(zip(cycles, frames)):
        test.send(cycle, frame)
        if number % 10000 == 9999:
            print(f"  framed {number + 1} events", flush=True)
    test.end(cycles[-1] + 400)


def check(test, run):
    counters = run.counters
    accepted = counters["CNT_ACCEPTED"]
    if accepted != EVENTS:
        raise AssertionError(f"{accepted} frames accepted for {EVENTS} events")
    dropped = sum(counters[name] for name in DROP_COUNTERS)
    if dropped != counters["CNT_DROP_FULL"]:
        raise AssertionError("frames dropped for a reason other than a full queue")
    frames = [frame.number for frame in run.frames if frame.outcome == "dropped full"]
    if len(frames) != dropped:
        raise AssertionError("dropped frames disagree with CNT_DROP_FULL")

    # Report the figures against the drop target
    fraction = dropped / accepted
    verdict = "MET" if fraction < DROP_LIMIT else "MISSED"
    recentered = counters["CNT_RECENTERED"]
    searched = len(run.records)
    levels = max(entry[0] for entry in run.timeline)
    span = test.arrivals[-1] - test.arrivals[0]
    rate = (EVENTS - 1) / span * 384.0
    test.note(f"offered {rate:.3f} million events per second over {span} cycles")
    test.note(f"drop fraction {dropped}/{accepted} = {100 * fraction:.4f}% "
              f"(target under {100 * DROP_LIMIT:.1f}%): {verdict}")
    test.note(f"re-centered {recentered}/{searched} = {100 * recentered / searched:.2f}%, "
              f"queue level at most {levels}")
    if frames:
        test.note(f"first dropped frames {frames[:10]}")
