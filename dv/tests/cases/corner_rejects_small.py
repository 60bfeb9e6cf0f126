"""Energy rejects ahead of good events at line rate and with a busy engine."""

import numpy as np

SEED = 125
OFFSETS = (-2, -1, 0, 1, 2)


def build(test):
    params = test.params
    peak = test.photopeak()
    e_low, e_high = peak * 45 // 100, peak * 13 // 10
    test.configure(kcode=2, e_low=e_low, e_high=e_high)
    test.sink(0, 1)
    side = test.geometry.side
    frames = iter(test.light_frames(600, p_compton=0.0,
                                    xy_box=(0.2 * side, 0.8 * side, 0.2 * side, 0.8 * side)))

    def good():
        for frame in frames:
            if e_low <= test.energy(frame) <= e_high:
                return frame
        raise RuntimeError("out of frames inside the energy window")

    # Rejects of every kind, at the window edges too
    def zero():
        frame = next(frames).copy()
        frame.charges[:] = 0
        return frame

    def below():
        frame = next(frames).copy()
        frame.charges = frame.charges // 4
        return frame

    def above():
        frame = next(frames).copy()
        frame.charges[:] = 4095
        return frame

    def edge(target):
        def tuned():
            # Scale the charges close to the target, then let one channel make up the rest
            for frame in frames:
                scaled = frame.copy()
                factor = target / max(test.energy(frame), 1)
                pedestal = test.tables.pedestal
                signal = np.maximum(frame.charges - pedestal, 0) * factor
                scaled.charges = np.minimum(np.rint(pedestal + signal), 4095).astype(np.int64)
                try:
                    return test.tune_energy(scaled, target)
                except RuntimeError:
                    continue
            raise RuntimeError(f"no frame tunes to energy {target}")
        return tuned

    makers = [zero, below, above, edge(e_low - 1), edge(e_high + 1)]
    for maker in makers:
        energy = test.energy(maker())
        if e_low <= energy <= e_high and energy:
            raise AssertionError(f"{maker.__name__} frame has energy {energy} inside the window")

    def rejects(count):
        return [makers[int(test.rng.integers(len(makers)))]() for _ in range(count)]

    # Runs of rejects between good frames at line rate
    burst = []
    for _ in range(40):
        burst += rejects(int(test.rng.integers(2, 14)))
        burst += [good() for _ in range(int(test.rng.integers(1, 3)))]
    burst += [edge(e_low)(), edge(e_high)()]
    beats = []
    for frame in burst:
        beats += frame.beats()
    cycle = test.send(20, beats) + 400

    # Place a good frame around the point where latency and engine time meet
    test.probes = []
    longest = (params.ii + min(OFFSETS) - params.beats) // params.beats
    for offset in OFFSETS:
        for run_length in sorted({1, longest}):
            leading = good()
            test.send(cycle, leading)
            run = test.predict()
            leave = next(frame.leave for frame in run.frames if frame.first == cycle)
            train = rejects(run_length)
            last = leave + params.ii - params.l1 + offset
            start = last - params.beats + 1 - run_length * params.beats
            if start < cycle + params.beats:
                raise AssertionError("reject run does not fit behind the leading frame")
            for frame in train:
                start = test.send(start, frame)
            test.send(start, good())
            test.probes.append((start, offset, run_length))
            cycle = last + 2 * params.l1 + 200

    # Release a reject's slot in the launch cycle of a waiting event, with a first beat there too
    test.together = []
    for _ in range(10):
        test.send(cycle, good())
        second = test.send(cycle + params.beats, good()) - params.beats
        run = test.predict()
        launch = next(frame.launch for frame in run.frames if frame.first == second)
        ending = test.send(launch - 4 - params.beats, rejects(1)[0]) - 1
        cycle = test.send(launch, good())
        test.together.append((ending, launch))
        cycle += 2 * params.l1 + 200
    test.end(cycle)


def check(test, run):
    frames = run.frames
    rejected = [frame for frame in frames if frame.outcome == "energy reject"]
    after = sum(1 for previous, frame in zip(frames, frames[1:])
                if previous.outcome == "energy reject" and frame.outcome == "output")
    launches = {frame.launch for frame in frames if frame.launch is not None}
    together = sum(1 for frame in rejected if frame.last + 5 in launches)
    if len(rejected) < 150 or after < 25:
        raise AssertionError(f"{len(rejected)} rejects, {after} good frames right after one")

    # Each probe must land on its intended side of the port formula
    by_first = {frame.first: frame for frame in frames}
    for first, offset, _ in test.probes:
        frame = by_first[first]
        if frame.outcome != "output":
            raise AssertionError(f"probe at {first} is {frame.outcome}")
    for ending, launch in test.together:
        frame = next(frame for frame in frames if frame.last == ending)
        if frame.outcome != "energy reject" or launch not in launches:
            raise AssertionError(f"reject ending in {ending} does not meet the launch in {launch}")
    test.note(f"{len(rejected)} rejects, {after} good frames right behind a reject, "
              f"{together} rejects released in a launch cycle, "
              f"{run.counters['CNT_DROP_FULL']} dropped full")
