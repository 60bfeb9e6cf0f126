"""Resets in the middle of a clear and of traffic, with the memory reset too."""

import targets

SEED = 223


def build(test):
    # Reset while both banks clear
    done = test.configure()
    done = test.clear(done)
    test.reset(done + 300, 6)

    # Configure again, clear, and reset with records in flight
    cycle = test.start(test.apb_free + 2)
    words = test.binned_words(120)
    end = test.traffic(cycle, words[:60])
    test.reset(end + 6, 5)

    # Configure, clear and run to a closed frame
    cycle = test.start(test.apb_free + 2)
    end = test.traffic(cycle, words[60:], gaps=(0, 2))
    test.close_frame(end + 200, 0)
    test.finish()


def measure(run, build, inputs):
    return [targets.closed_frames(run)]
