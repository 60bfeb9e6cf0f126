"""Line-rate bursts that fill the queue."""

import numpy as np
import readout

SEED = 105


def build(test):
    test.sink(0, 1)
    frames = test.light_frames(60, scatter_fraction=0.5)

    # Vary the energy and the saturated count from frame to frame
    burst = []
    for number, frame in enumerate(frames[:30]):
        shaped = frame.copy()
        brightest = np.argsort(-shaped.charges)[:number % 6]
        shaped.charges[brightest] = 4095
        burst += shaped.beats()
    test.send(20, burst)

    # Stall the sink through the burst where the engine would keep up with line rate
    params = test.params
    if 30 - 17 - 30 * params.beats / params.ii < 3:
        test.sink(20, 0)
        test.sink(20 + len(burst) + 100, 1)

    # Fill the queue behind four held credits, then truncate the open frame in the last slot
    start = 20 + len(burst) + 8000
    test.sink(start, 0)
    early = []
    for frame in frames[30:34]:
        early += frame.beats()
    test.send(start + 10, early)
    full = []
    for frame in frames[34:49]:
        full += frame.beats()
    full += readout.cut_by_next(frames[49].beats(), 7, frames[50].beats())
    full += frames[51].beats()

    # Start filling once the four held events have launched
    fill = start + 10 + 4 * test.params.ii + 100
    test.send(fill, full)
    test.sink(fill + 1700, 1)
    test.end(fill + 1700 + 20 * test.params.ii)


def check(test, run):
    burst = run.frames[:30]
    dropped = [frame.number for frame in burst if frame.outcome == "dropped full"]
    if not dropped:
        raise AssertionError(f"the burst dropped only {len(dropped)} frames")
    tail = {frame.number: frame.outcome for frame in run.frames[30:]}
    if tail[49] != "truncation (channel 0)" or tail[50] != "output" or tail[51] != "dropped full":
        raise AssertionError(f"slot reuse not as intended: {tail}")
    test.note(f"dropped in the burst: {dropped}")
