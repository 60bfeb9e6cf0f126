"""ANGLES at its reset value, after power-on and after a reset in traffic."""

import numpy as np

import scanner as scanners
import targets
from thy_hist_model import PAGE, REG, decode_records

SEED = 331
ANGLES_MAX = 1023


def configure(test, cycle):
    """Write the tables and every configuration register but ANGLES."""
    layout = scanners.Layout(angles=1, radial=16, radial_mm=24.0, ring_mm=25.6, span=3,
                             tof_bins=2, tof_mm=200.0, bin_bytes=test.build.bin_bytes)
    values, _, _, size = scanners.registers(layout, test.build.rings_max)

    # Size the bank so that angle 1023 still lands inside it
    size = -(-(size + ANGLES_MAX * values["ANGLE_STRIDE"]) // PAGE) * PAGE
    return test.configure(cycle, layout=layout, omit=("ANGLES",),
                          BANK_SIZE_LO=size & 0xFFFFFFFF, BANK_SIZE_HI=size >> 32)


def pick_words(test, across, within):
    """Return prompt records that bin, most of them between the two rings."""
    # Split the binned records by ring
    per_ring = test.scanner.per_ring
    words = test.binned_words(4 * (across + within), delayed=0.0)
    fields = decode_records(words)
    spans = fields["module_a"] // per_ring != fields["module_b"] // per_ring
    first = [word for word, span in zip(words, spans) if span][:across]
    second = [word for word, span in zip(words, spans) if not span][:within]
    if len(first) < across or len(second) < within:
        raise ValueError(f"only {len(first)} records across the rings and {len(second)} "
                         "within one ring")
    chosen = first + second
    test.rng.shuffle(chosen)

    # Show how many directions the records cover at a finer angle count
    spread = test.geometry(dict(test.regs, ANGLES=16)).bins(chosen)["angle"]
    test.note(f"{across} records across the rings and {within} within one, "
              f"{len(np.unique(spread))} of 16 angle bins at ANGLES 16")
    return chosen


def build(test):
    # Configure without ANGLES and read it back
    done = configure(test, test.apb_free + 2)
    test.read(done, "ANGLES")

    # Clear bank 0 and bin prompt records into it
    test.clear(0, (0,))
    cycle = test.enable(test.wait_clean(0, (0,)), 0, prompt=1, delayed=0) + 2
    words = pick_words(test, 120, 40)
    end = test.traffic(cycle, words, gaps=(0, 2))
    test.close_frame(end + 200, 0)

    # Reset while bank 1 takes records
    test.clear(0, (1,))
    cycle = test.enable(test.wait_clean(0, (1,)), 1, prompt=1, delayed=0) + 2
    last = test.traffic(cycle, words[:80], gaps=(1, 3))
    test.reset(cycle + 120, 5)
    test.note(f"reset from {cycle + 120} to {cycle + 124}")

    # Configure again without ANGLES and run bank 1 to a closed frame. Wait for the records
    # left over from the reset to be discarded first, so that the block is idle for every write.
    done = configure(test, max(test.apb_free, last) + 200)
    test.read(done, "ANGLES")
    test.clear(0, (1,))
    cycle = test.enable(test.wait_clean(0, (1,)), 1, prompt=1, delayed=0) + 2
    end = test.traffic(cycle, words[80:], gaps=(0, 2))
    test.close_frame(end + 200, 1)
    test.finish()


def measure(run, build, inputs):
    reads = [access.rdata for access in inputs.accesses
             if not access.write and access.address == REG["ANGLES"]]
    verdict = "PASS" if reads == [1, 1] else "FAIL"
    return [targets.closed_frames(run),
            f"{verdict} ANGLES read {reads} after the two resets, 1 expected in each"]
