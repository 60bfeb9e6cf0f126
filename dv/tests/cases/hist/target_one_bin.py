"""Records per cycle into one bin and into the eight lanes of one word."""

import scanner as scanners
import targets
from thy_hist_model import record_word

SEED = 337
BUILDS = ("default",)
RECORDS = 20000


def build(test):
    test.memory.update(read_latency=(100, 100), write_latency=(100, 100), out_of_order=1)
    shape = scanners.Layout(angles=16, radial=192, radial_mm=2.0, ring_mm=25.6, span=3,
                            tof_bins=2, tof_mm=200.0, bin_bytes=test.build.bin_bytes)
    done = test.configure(layout=shape)
    test.clear(done, (0,))
    cycle = test.enable(test.wait_clean(0, (0,)), 0) + 2

    # Move a LOR between opposite modules in parallel until one word has every lane hit
    geometry = test.geometry()
    family = []
    for step in range(-4000, 4000, 20):
        side_a = (6554 + step, 6554, 16, 8176)
        side_b = (6554 - step, 6554, 16, 8176)
        family.append(record_word(1, 3, 15, 0, 0, side_a, side_b))
    result = geometry.bins(family)
    lanes = {}
    for word, offset, cause in zip(family, result["offset"], result["cause"]):
        if cause == 0:
            address, lane = geometry.address(0, int(offset))
            lanes.setdefault(address, {})[lane] = word
    full = [found for found in lanes.values() if len(found) == test.build.lanes]
    if not full:
        raise ValueError("no word of the family has every lane hit")
    eight = list(full[0].values())
    one = eight[0]
    traffic = [one] * RECORDS + [eight[i % len(eight)] for i in range(RECORDS)]
    end = test.traffic(cycle, traffic, rate=0.9)
    test.close_frame(end + 3000, 0)
    test.finish()


def measure(run, build, inputs):
    takes = inputs.takes
    lines = [targets.closed_frames(run)]
    rate, start, end = targets.take_rate(takes, 0, RECORDS)
    lines.append(targets.rate_line("one bin", rate, 0.9, start, end, RECORDS))
    rate, start, end = targets.take_rate(takes, RECORDS, RECORDS)
    lines.append(targets.rate_line("eight bins of one word", rate, 0.9, start, end, RECORDS))
    return lines
