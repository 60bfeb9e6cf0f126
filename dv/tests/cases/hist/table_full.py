"""Every entry of the pending table busy, with updates waiting at the FIFO head."""

import targets

SEED = 251


def build(test):
    test.memory.update(read_latency=(150, 250), write_latency=(150, 250))
    cycle = test.start()
    words = test.binned_words(500)
    end = test.traffic(cycle, words)
    test.close_frame(end + 500, 0)
    test.finish()


def measure(run, build, inputs):
    frame = run.frames[0]
    words = len(frame.lanes())
    verdict = "PASS" if words > 2 * build.pending else "FAIL"
    return [targets.closed_frames(run),
            f"{verdict} {words} distinct words against {build.pending} entries"]
