"""Equal modules and points, angles at 0 and near pi, and every range edge."""

import numpy as np

import scanner as scanners
import targets
from thy_hist_model import record_word

SEED = 307
TWIN = 50


def layout(build):
    return scanners.Layout(angles=8, radial=8, radial_mm=48.0, ring_mm=25.6, span=3,
                           max_difference=1, tof_bins=2, tof_mm=200.0,
                           bin_bytes=build.bin_bytes)


def build(test):
    shape = layout(test.build)
    done = test.configure(layout=shape, RINGS=3, Z_MIN=round(-38.4 * 1024) & 0x3FFFFF,
                          TOF_STRIDE=4096, KIND_STRIDE=8192, BANK_SIZE_LO=8192,
                          BANK_SIZE_HI=0, BANK1_BASE_LO=0x10000, BANK1_BASE_HI=0x10,
                          MODULE_ENABLE_HI=((1 << 16) - 1) | 1 << (TWIN - 32))

    # Module TWIN sits on module 0, and one plane entry has a negative offset
    test.module(done, TWIN, test.modules[0])
    test.plane(done, test.build.rings_max - 1 + 2, (-100 & 0xFFFF) | 1 << 31)
    picked = edge_records(test)

    # Move KIND_STRIDE so that one delayed record lands exactly on BANK_SIZE
    result = test.geometry().bins(picked)
    prompt = [(int(o), w) for o, w, c, k in zip(result["offset"], picked, result["cause"],
                                                 result["kind"]) if c == 0 and k == 0 and o > 0]
    offset, word = max(prompt)
    test.set(0, "KIND_STRIDE", 8192 - offset)
    picked.append(word | 1 << 64)
    test.note(f"KIND_STRIDE {8192 - offset}, a delayed record at offset 8192")
    test.clear(0)
    cycle = test.enable(test.wait_clean(0), 0) + 2
    end = test.traffic(cycle, picked, gaps=(0, 2))
    test.close_frame(end + 300, 0)

    # Delayed records with CTRL.DELAYED cleared, into bank 1
    cycle = test.enable(test.apb_free + 20, 1, delayed=0) + 2
    end = test.traffic(cycle, [word | 1 << 64 for word in picked[:10]])
    test.close_frame(end + 300, 1)
    test.finish()


def edge_records(test):
    geometry = test.geometry()
    words = []
    side = (6554, 6554, 16, 8176)

    # Equal modules, equal points and twins at different points
    words.append(record_word(1, 7, 7, 0, 0, side, side))
    words.append(record_word(2, 0, TWIN, 0, 0, side, side))
    words.append(record_word(3, 0, TWIN, 0, 0, side, (100, 6554, 16, 8176)))

    # Horizontal LORs between modules 0 and 12: phi at 0 and just below pi
    for pos_x in (3000, 6554, 9000):
        first = (pos_x, 6554, 16, 8176)
        py0 = geometry.points(np.array([0]), np.array([pos_x]), np.array([6554]),
                              np.array([16]))[1][0]
        for target, kinds in ((py0, (12, 0)), (py0, (0, 12)), (py0 + 1, (0, 12))):
            for guess in range(13107 - pos_x - 4, 13107 - pos_x + 5):
                py = geometry.points(np.array([12]), np.array([guess]), np.array([6554]),
                                     np.array([16]))[1][0]
                if py == target:
                    second = (guess, 6554, 16, 8176)
                    a, b = (first, second) if kinds[0] == 0 else (second, first)
                    words.append(record_word(4, kinds[0], kinds[1], 0, 0, a, b))
                    break

    # Range edges from a pool of random records
    pool = test.candidates(60000, modules=range(48), dt_range=400)
    rings = test.regs["RINGS"]
    value = test.regs
    edges = [
        lambda r: (r["cause"] == 6) & (r["radial"] == -1),
        lambda r: (r["cause"] == 0) & (r["radial"] == 0),
        lambda r: (r["cause"] == 0) & (r["radial"] == value["RADIAL"] - 1),
        lambda r: (r["cause"] == 6) & (r["radial"] == value["RADIAL"]),
        lambda r: (r["cause"] == 4) & ((r["ring1"] == -1) | (r["ring2"] == -1)),
        lambda r: (r["cause"] == 4) & ((r["ring1"] == rings) | (r["ring2"] == rings)),
        lambda r: (r["cause"] == 0) & (r["ring1"] == 0) & (r["ring2"] == 0),
        lambda r: (r["cause"] == 0) & (r["ring1"] == rings - 1) & (r["ring2"] == rings - 1),
        lambda r: (r["cause"] == 5) & (r["plane"] < 0),
        lambda r: (r["cause"] == 5) & (r["plane"] >= 0),
        lambda r: (r["cause"] == 7) & (r["tof"] == -1),
        lambda r: (r["cause"] == 0) & (r["tof"] == 0),
        lambda r: (r["cause"] == 0) & (r["tof"] == value["TOF_BINS"] - 1),
        lambda r: (r["cause"] == 7) & (r["tof"] == value["TOF_BINS"]),
        lambda r: (r["cause"] == 8) & (r["offset"] > 8192),
        lambda r: (r["cause"] == 0) & (r["offset"] >= 8192 - 4096),
    ]
    for number, predicate in enumerate(edges):
        found = test.pick(pool, predicate, 3)
        if not found:
            test.note(f"edge {number} has no record in the pool")
        words += found
    return words


def measure(run, build, inputs):
    counts = run.frames[0].counts()
    counts["REJECT_KIND"] = run.frames[1].counts()["REJECT_KIND"] if len(run.frames) > 1 else 0
    causes = [name for name in counts if name.startswith("REJECT_") and counts[name] == 0]
    verdict = "PASS" if not causes else "FAIL"
    return [targets.closed_frames(run),
            f"{verdict} every reject cause seen" + (f", missing {causes}" if causes else "")]
