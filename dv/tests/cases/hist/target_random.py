"""Records per cycle on random bins over more than 2**20 bins, with latency 100."""

import scanner as scanners
import targets

SEED = 347
BUILDS = ("default",)
RECORDS = 20000


def layout(build):
    return scanners.Layout(angles=384, radial=192, radial_mm=2.0, ring_mm=12.8, span=3,
                           max_difference=1, tof_bins=1, tof_mm=2000.0, kinds=1,
                           bin_bytes=build.bin_bytes)


def build(test):
    test.memory.update(read_latency=(100, 100), write_latency=(100, 100), out_of_order=1)
    shape = layout(test.build)
    done = test.configure(layout=shape, TOF_SCALE=0, TOF_CENTER=0)
    test.note(f"{shape.angles * shape.radial * shape.planes} bins")
    test.clear(done, (0,))
    cycle = test.enable(test.wait_clean(0, (0,)), 0, delayed=0) + 2
    words = test.binned_words(RECORDS, delayed=0.0)
    end = test.traffic(cycle, words)
    test.close_frame(end + 2000, 0)
    test.finish()


def measure(run, build, inputs):
    frame = run.frames[0]
    rate, start, end = targets.take_rate(inputs.takes, 0, RECORDS)
    return [targets.closed_frames(run),
            targets.rate_line(f"random bins ({len(frame.lanes())} words hit)", rate, 0.25,
                              start, end, RECORDS)]
