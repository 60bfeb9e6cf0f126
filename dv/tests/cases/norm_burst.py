"""Line-rate burst through the norm steps with a ready sink."""

import thy_model

SEED = 152
FRAMES = 30
NORM_LANES = 16
RECENTERED = (0, 1, 2, 12, 13)


def build(test):
    test.sink(0, 1)

    # Mix in re-centered events, which hold the engine longer, so that a queue builds up even
    # where II equals line rate
    single = []
    recentered = []
    for frame in test.light_frames(400, p_compton=0.0):
        result = test.result(frame)[1]
        (recentered if result.recentered else single).append(frame)
    if len(single) < FRAMES or len(recentered) < len(RECENTERED):
        raise RuntimeError(f"{len(single)} single-pass and {len(recentered)} re-centered frames")
    single = iter(single)
    recentered = iter(recentered)
    test.burst = [next(recentered if number in RECENTERED else single) for number in range(FRAMES)]
    beats = []
    for frame in test.burst:
        beats += frame.beats()
    test.start = 20
    cycle = test.send(test.start, beats)
    test.end(cycle + (thy_model.PKG["QUEUE_EVENTS"] + 2) * test.params.ii + test.params.l1)


def expected(test):
    """Return (drops, takes, launches, leaves) worked out from the timing rules."""
    params = test.params
    steps = -(-params.n_ch // NORM_LANES)
    p = 17 + steps
    queue = thy_model.PKG["QUEUE_EVENTS"]
    claims = []
    releases = []
    drops = []
    takes = {}
    launches = {}
    leaves = {}
    free = 0
    for number, frame in enumerate(test.burst):
        first = test.start + number * params.beats
        last = first + params.beats - 1

        # Count held slots, where a slot released by a launch is free from the next cycle
        held = sum(claim < first for claim in claims) - sum(release < first for release in releases)
        if held >= queue:
            drops.append(number)
            continue
        claims.append(first)
        result = test.result(frame)[1]
        extra = params.sched_g + result.repass if result.recentered else 0
        if not launches:
            takes[number] = last + 7
        else:
            takes[number] = max(last + 7, launches[max(launches)] + 5)
        launches[number] = max(takes[number] + 10 + steps, free)
        free = launches[number] + params.ii + extra
        leaves[number] = launches[number] + params.l1 - p + extra
        releases.append(launches[number])
    return drops, takes, launches, leaves


def check(test, run):
    params = test.params
    drops, takes, launches, leaves = expected(test)
    burst = run.frames[:FRAMES]
    seen = [frame.number for frame in burst if frame.outcome == "dropped full"]
    if seen != drops:
        raise AssertionError(f"dropped {seen}, the timing rules give {drops}")
    for number, take in takes.items():
        frame = burst[number]
        got = (frame.take, frame.launch, frame.leave)
        if got != (take, launches[number], leaves[number]):
            raise AssertionError(f"frame {number}: take, launch and leave {got}, the timing rules "
                                 f"give {(take, launches[number], leaves[number])}")

    # Count the takes that wait for norm and the launches that wait for the engine
    kept = sorted(takes)
    waited = sum(takes[b] == launches[a] + 5 for a, b in zip(kept, kept[1:]))
    engine = sum(launches[b] > takes[b] + 10 + params.norm_steps for b in kept[1:])
    if not waited:
        raise AssertionError("no take waits for norm to become free")
    test.note(f"{len(kept)} kept, dropped {drops}, {waited} takes at launch + 5, "
              f"{engine} launches held by the engine")
