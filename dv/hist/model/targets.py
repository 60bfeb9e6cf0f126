"""Figures that target cases measure."""

import thy_hist_model as model


def take_rate(takes, first, count):
    """Return (records per cycle, first cycle, last cycle) of ``count`` takes from index
    ``first``."""
    window = takes[first:first + count]
    if len(window) < count or count < 2:
        return None, None, None
    start, end = window[0][0], window[-1][0]
    return (count - 1) / max(1, end - start), start, end


def rate_line(label, rate, least, start, end, count):
    if rate is None:
        return f"FAIL {label}: fewer than {count} records taken"
    verdict = "PASS" if rate >= least else "FAIL"
    return (f"{verdict} {label}: {rate:.3f} records per cycle over {count} records from "
            f"{start} to {end}, target {least}")


def closed_frames(run):
    """Return a line on the frames that hold records and whether each closed."""
    frames = [frame for frame in run.frames if frame.words and frame.abandoned is None]
    open_frames = [frame for frame in frames if frame.close is None]
    if open_frames:
        frame = open_frames[0]
        return (f"FAIL {len(open_frames)} of {len(frames)} frames with records never closed, "
                f"the first of bank {frame.bank} from {frame.start}")
    return f"PASS {len(frames)} frames with records closed and compared"


def clears(run, most_per_burst=None):
    """Return one line per clear that finished, with its rate."""
    lines = []
    for clear in run.clears:
        if clear["end"] is None:
            continue
        bursts = clear["size"] // model.CLEAR_BYTES
        cycles = clear["end"] - clear["start"]
        per_burst = cycles / bursts
        verdict = "PASS" if most_per_burst is None or per_burst <= most_per_burst else "FAIL"
        bound = f", at most {most_per_burst}" if most_per_burst is not None else ""
        lines.append(f"{verdict} clear of bank {clear['bank']}: {bursts} bursts in {cycles} "
                     f"cycles, {per_burst:.2f} cycles per burst{bound}")
    return lines


def counter_reads(inputs, name, bank=None):
    """Return the values of every read of one counter, in order."""
    address = model.counter_address(name, bank)
    return [access.rdata for access in inputs.accesses
            if not access.write and access.address == address]
