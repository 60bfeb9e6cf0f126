"""Random sink stalls, contents and order only."""

SEED = 107


def build(test):
    test.sink(0, 1)
    frames = test.light_frames(60)
    cycles = test.poisson_cycles(len(frames), 400, 20)
    for cycle, frame in zip(cycles, frames):
        test.send(cycle, frame)
    test.sink_random(100, 40, 7)
    test.sink(cycles[-1] + 400, 1)
    test.end(cycles[-1] + 800)
