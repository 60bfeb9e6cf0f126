"""More hits on one lane than a table entry can count while its read is out."""

import targets

SEED = 257


def build(test):
    test.memory.update(read_latency=(600, 600), write_latency=(20, 40))
    cycle = test.start()
    word = test.binned_words(1)[0]
    other = test.binned_words(3)[1:]
    end = test.traffic(cycle, [word] * 700 + other + [word] * 20, rate=0.2)
    test.close_frame(end + 1500, 0)
    test.finish()


def measure(run, build, inputs):
    frame = run.frames[0]
    counts = [count for lanes in frame.lanes().values() for count in lanes.values()]
    verdict = "PASS" if max(counts) > 255 else "FAIL"
    return [targets.closed_frames(run), f"{verdict} {max(counts)} increments of one lane"]
