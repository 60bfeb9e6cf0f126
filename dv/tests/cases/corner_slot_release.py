"""Slot release and first beat in one cycle with a full queue."""

SEED = 121
QUEUE = 16


def next_launch(test, after):
    """Return the first launch cycle after ``after`` in a fresh prediction."""
    run = test.predict()
    return min(frame.launch for frame in run.frames
               if frame.launch is not None and frame.launch > after)


def build(test):
    params = test.params
    beats = params.beats
    side = test.geometry.side
    frames = iter(test.light_frames(80, p_compton=0.0,
                                    xy_box=(0.2 * side, 0.8 * side, 0.2 * side, 0.8 * side)))
    zero = test.light_frames(1)[0]
    zero.charges[:] = 0
    test.trials = []

    # Stall the sink until the probes with a held queue are placed
    test.sink(0, 0)
    reopen = test.add(20000, "SINK", 1)

    # Hold every credit with four launched events
    cycle = 20
    for _ in range(4):
        cycle = test.send(cycle, next(frames))
    fourth = sorted(frame.launch for frame in test.predict().frames)[3]

    # Fill 15 slots behind the held credits
    cycle = fourth + 10
    for _ in range(QUEUE - 1):
        cycle = test.send(cycle, next(frames))

    # Reject in the cycle of a first beat, which finds the queue still full
    rejected = test.send(cycle, zero) - 1
    test.send(rejected + 5, next(frames))
    test.trials.append(("reject, same cycle", rejected + 5, "dropped full", QUEUE, "reject",
                        rejected + 5))

    # Reject one cycle before the first beat, which takes the slot
    rejected = test.send(rejected + 5 + beats, zero) - 1
    cycle = test.send(rejected + 6, next(frames))
    test.trials.append(("reject, one cycle later", rejected + 6, "output", QUEUE - 1, "reject",
                        rejected + 5))

    # Open the sink with the queue full
    cycle = test.send(cycle + 20, next(frames))
    reopen.cycle = cycle + 50

    # Launch in the cycle of a first beat, then refill the slot
    launch = next_launch(test, reopen.cycle)
    test.send(launch, next(frames))
    test.send(launch + beats, next(frames))
    test.trials.append(("launch, same cycle", launch, "dropped full", QUEUE, "launch", launch))

    # Launch one cycle before the first beat
    launch = next_launch(test, launch)
    test.send(launch + 1, next(frames))
    test.trials.append(("launch, one cycle later", launch + 1, "output", QUEUE - 1, "launch",
                        launch))

    # Single first beat at the launch, the full frame one cycle later
    launch = next_launch(test, launch)
    test.send(launch, next(frames).beats()[:1])
    test.send(launch + 1, next(frames))
    test.trials.append(("launch, single beat", launch, "dropped full", QUEUE, "launch", launch))
    test.trials.append(("launch, after single beat", launch + 1, "output", QUEUE - 1, "launch",
                        launch))

    # Open the last slot and cut it with the next frame's first beat
    launch = next_launch(test, launch)
    cut = next(frames).beats()[:7]
    test.send(launch + 1, cut)
    test.send(launch + 8, next(frames))
    test.trials.append(("truncated while full", launch + 1, "truncation (channel 0)", QUEUE - 1,
                        None, None))
    test.trials.append(("reuse of the cut slot", launch + 8, "output", QUEUE, None, None))

    # Single first beat at a reject with the queue refilled after a launch
    launch = next_launch(test, launch + 8)
    rejected = test.send(launch + 1, zero) - 1
    test.send(rejected + 5, next(frames).beats()[:1])
    cycle = test.send(rejected + 6, next(frames))
    test.trials.append(("reject, single beat", rejected + 5, "dropped full", QUEUE, "reject",
                        rejected + 5))
    test.trials.append(("reject, after single beat", rejected + 6, "output", QUEUE - 1, "reject",
                        rejected + 5))
    test.end(cycle + 100)


def check(test, run):
    by_first = {frame.first: frame for frame in run.frames}
    by_last = {frame.last: frame for frame in run.frames if frame.last is not None}
    launches = {frame.launch for frame in run.frames if frame.launch is not None}
    for label, first, outcome, level, kind, release in test.trials:
        frame = by_first[first]
        if frame.outcome != outcome:
            raise AssertionError(f"{label}: frame at {first} is {frame.outcome}, not {outcome}")
        if run.timeline[first][0] != level:
            raise AssertionError(f"{label}: {run.timeline[first][0]} slots in use at the first "
                                 f"beat, intended {level}")

        # Find the release in the probe's own cycle or the one before
        if kind == "launch" and release not in launches:
            raise AssertionError(f"{label}: no launch in cycle {release}")
        if kind == "reject":
            source = by_last.get(release - 5)
            if source is None or source.outcome != "energy reject":
                raise AssertionError(f"{label}: no energy reject released a slot in {release}")
    test.note("probes: " + ", ".join(f"{trial[0]} at {trial[1]}" for trial in test.trials))
