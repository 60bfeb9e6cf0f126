"""Records offered back to back while enabled all reach the bank."""

import targets

SEED = 401
RECORDS = 600


def build(test):
    # Offer a dense burst, so the credits run out and come back
    test.memory.update(read_latency=(20, 40), write_latency=(20, 40))
    cycle = test.start()
    end = test.traffic(cycle, test.binned_words(RECORDS, delayed=0.0))

    # Close the frame and read it back
    test.close_frame(end + 500, 0)
    test.finish()


def measure(run, build, inputs):
    accepted = sum(len(frame.words) for frame in run.frames)
    verdict = "PASS" if accepted == RECORDS else "FAIL"
    return [targets.closed_frames(run),
            f"{verdict} {accepted} of {RECORDS} records accepted while enabled"]
