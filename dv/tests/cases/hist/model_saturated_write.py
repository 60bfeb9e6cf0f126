"""Saturated table writes held in flight across a disable or a swap."""

import targets
from thy_hist_model import DRAINING

SEED = 359
BUILDS = ("small", "default", "wide")

# The stand-in design answers every write at once, so it cannot hold a B
EMULATE = False

WRITE_LATENCY = 300

# Cycles from a record's take to the AW of its table write at a read latency of 10, and
# from one AW of an entry to its next, as seen in the trace of every build
AW_DELAY = 57
REWRITE_DELAY = WRITE_LATENCY + 5

# Offsets of the disable from the AW, the exact meeting first
DISABLE_OFFSETS = (1, 0, 2, -1, 150)


def build(test):
    test.memory.update(write_latency=(WRITE_LATENCY, WRITE_LATENCY))
    done = test.configure()
    geometry = test.geometry()
    words = test.binned_words(400)
    result = geometry.bins(words)

    # Pick the two records of lowest offset in different words, so both land in the first
    # clear burst, which overlaps a stale write if the bank closes early
    order = sorted(range(len(words)), key=lambda index: int(result["offset"][index]))
    chosen = []
    for index in order:
        address, lane = geometry.address(0, int(result["offset"][index]))
        if all(address != other for other, _, _ in chosen):
            chosen.append((address, lane, words[index]))
        if len(chosen) == 2:
            break
    (full_word, full_lane, full_record), (near_word, near_lane, near_record) = chosen
    others = [word for word, offset in zip(words, result["offset"])
              if geometry.address(0, int(offset))[0] not in (full_word, near_word)]

    # Preset one lane at BIN_MAX and another one below it
    top = test.build.bin_max
    test.presets[full_word << 4] = top << (full_lane * test.build.bin_w)
    test.presets[near_word << 4] = (top - 1) << (near_lane * test.build.bin_w)
    test.note(f"lane {full_lane} of 0x{full_word << 4:010x} preset to {top}, lane {near_lane} "
              f"of 0x{near_word << 4:010x} to {top - 1}")

    # Clear both banks with the presets
    test.clear(done)
    test.wait_clean(0)

    # Disable around the AW of a write whose one increment saturates
    for offset in DISABLE_OFFSETS:
        at = test.enable(test.apb_free, 0) + 20
        test.record(at, full_record)
        aw = at + AW_DELAY
        test.disable(aw + offset - 1)
        test.note(f"saturating record at {at}, AW near {aw}, ENABLE cleared at {aw + offset}")
        test.clear(aw + 100, (0,))
        test.wait_state(aw + 150, 0, DRAINING, 20, wait=False)
        test.wait_closed(0, 0)
        test.snapshot(0)
        test.read_counters(0, banks=(0,))
        test.clear(0, (0,))
        test.wait_clean(0, (0,))

    # Swap by a frame pulse in the cycle after the AW, bank 1 being clean
    at = test.enable(test.apb_free, 0) + 20
    test.record(at, full_record)
    aw = at + AW_DELAY
    test.frame(aw + 1)
    test.note(f"saturating record at {at}, AW near {aw}, frame pulse at {aw + 1}")
    test.clear(aw + 100, (0,))
    test.wait_state(aw + 150, 0, DRAINING, 20, wait=False)
    test.traffic(aw + 20, others[:10], gaps=(0, 2))
    test.wait_closed(0, 0)
    test.clear(0, (0,))
    test.wait_clean(0, (0,))

    # Swap back, then r1 allocates, r2 hits while reading and r3 hits while writing
    at = test.swap(test.apb_free) + 20
    test.record(at, near_record)
    test.record(0, near_record)
    test.record(at + AW_DELAY + 60, near_record)
    aw = at + AW_DELAY + REWRITE_DELAY
    test.disable(aw)
    test.note(f"three records from {at}, second AW near {aw}, ENABLE cleared at {aw + 1}")
    test.wait_closed(aw + 150, 0)
    test.wait_closed(0, 1)
    test.snapshot(0)
    test.read_counters(0)

    # Run a full frame in bank 0 after its clear
    test.clear(0, (0,))
    cycle = test.enable(test.wait_clean(0, (0,)), 0) + 2
    end = test.traffic(cycle, others[10:170] + [full_record, near_record] * 3, gaps=(0, 2))
    test.close_frame(end + 400, 0)
    test.finish()


def measure(run, build, inputs):
    lines = [targets.closed_frames(run)]

    # Every short frame holds a write that the memory answers no sooner than its latency
    short = [frame for frame in run.frames if 0 < len(frame.words) <= 3]
    early = [frame for frame in short
             if frame.close is None or frame.close - frame.cycles[-1] < WRITE_LATENCY]
    held = [frame.close - frame.cycles[-1] for frame in short if frame.close is not None]
    verdict = "PASS" if len(short) == len(DISABLE_OFFSETS) + 2 and not early else "FAIL"
    lines.append(f"{verdict} {len(short)} frames of saturating writes, cycles from the last "
                 f"record to the close {held}, each at least {WRITE_LATENCY}")

    saturated = targets.counter_reads(inputs, "SATURATED", 0)
    count = len(DISABLE_OFFSETS)
    verdict = "PASS" if saturated[:count] == [1] * count else "FAIL"
    lines.append(f"{verdict} SATURATED of bank 0 read {saturated}")
    return lines
