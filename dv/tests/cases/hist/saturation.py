"""Lanes preset near BIN_MAX so that increments saturate."""

import targets

SEED = 263


def build(test):
    done = test.configure()
    geometry = test.geometry()
    words = test.binned_words(400)
    result = geometry.bins(words)

    # Preset the word of each of eight records, its lane three below BIN_MAX
    chosen = {}
    for word, offset in zip(words, result["offset"]):
        address, lane = geometry.address(0, int(offset))
        if address not in chosen and len(chosen) < 8:
            chosen[address] = (word, lane)
    top = test.build.bin_max
    for number, (address, (word, lane)) in enumerate(chosen.items()):
        data = 0
        for other in range(test.build.lanes):
            value = top - 3 if other == lane else int(test.rng.integers(0, top + 1))
            if number == 0 and other == lane:
                value = top
            data |= value << (other * test.build.bin_w)
        test.presets[address << 4] = data

    test.clear(done)
    cycle = test.enable(test.wait_clean(0), 0) + 2
    traffic = [word for word, _ in chosen.values() for _ in range(6)]
    test.rng.shuffle(traffic)
    end = test.traffic(cycle, traffic + words[:50], gaps=(0, 2))
    test.close_frame(end + 300, 0)
    test.finish()


def measure(run, build, inputs):
    saturated = targets.counter_reads(inputs, "SATURATED", 0)
    verdict = "PASS" if saturated and saturated[-1] >= 24 else "FAIL"
    return [targets.closed_frames(run), f"{verdict} SATURATED read {saturated}"]
