"""Poisson traffic at k = 1."""

SEED = 102


def build(test):
    # Window around the photopeak so that scattered and edge events fall out
    peak = test.photopeak()
    test.configure(kcode=0, e_low=peak * 45 // 100, e_high=peak * 13 // 10)
    test.sink(0, 1)

    # Poisson arrivals at one event per 320 cycles
    frames = test.light_frames(300, scatter_fraction=0.2)
    cycles = test.poisson_cycles(len(frames), 320, 20)
    for cycle, frame in zip(cycles, frames):
        test.send(cycle, frame)
    test.end(cycles[-1] + 400)
