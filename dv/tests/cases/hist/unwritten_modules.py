"""Records that name modules software never wrote, from random initial state."""

import numpy as np

import targets

SEED = 239


def build(test):
    # Write and enable the first ring only
    done = test.configure(modules=range(24))
    test.clear(done)
    cycle = test.enable(test.wait_clean(0), 0) + 2

    # Mix records of the first ring with records naming other modules
    inside = test.binned_words(60)
    outside = test.candidates(60, modules=range(24, 64))
    words = inside + outside
    order = np.random.default_rng(test.seed).permutation(len(words))
    end = test.traffic(cycle, [words[i] for i in order], gaps=(0, 2))
    test.close_frame(end + 200, 0)
    test.finish()


def measure(run, build, inputs):
    frame = run.frames[0]
    counts = frame.counts()
    verdict = "PASS" if counts["REJECT_MODULE"] >= 55 else "FAIL"
    return [targets.closed_frames(run),
            f"{verdict} {counts['REJECT_MODULE']} records rejected for their module"]
