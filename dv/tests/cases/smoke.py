"""Smoke test."""

SEED = 101


def build(test):
    # Spread photopeak and Compton events with a ready sink
    test.sink(0, 1)
    cycle = 20
    for frame in test.light_frames(40):
        test.send(cycle, frame)
        cycle += 400
    test.end(cycle + 400)
