"""Readout ASIC framing model."""

import numpy as np

LANES = 4
CHARGE_MASK = 0xFFF
STAMP_MASK = 0xFFFFF
CHANNEL_MASK = 0xFF


def beats_for(n_ch):
    """Return the number of 128-bit beats in a frame."""
    return -(-n_ch // LANES)


def frame(charges, stamps, hits):
    """Return one event as (tdata, tuser, tlast) beats of Python ints."""
    charges = np.asarray(charges)
    stamps = np.asarray(stamps)
    hits = np.asarray(hits)
    n_ch = len(charges)
    beats = []
    for beat in range(beats_for(n_ch)):
        tdata = 0
        tuser = ((LANES * beat) & CHANNEL_MASK) << 4
        for lane in range(LANES):
            channel = LANES * beat + lane
            if channel >= n_ch:
                break
            word = (int(charges[channel]) & CHARGE_MASK) | ((int(stamps[channel]) & STAMP_MASK) << 12)
            tdata |= word << (32 * lane)
            tuser |= int(bool(hits[channel])) << lane
        beats.append((tdata, tuser, 0))
    tdata, tuser, _ = beats[-1]
    beats[-1] = (tdata, tuser, 1)
    return beats


def event_frames(events):
    """Return the frames of a batch of events."""
    return [frame(events.charges[i], events.stamps[i], events.hits[i]) for i in range(len(events))]


def deframe(beats, n_ch):
    """Return (charges, stamps, hits) of a frame, or raise ValueError on a bad one."""
    if len(beats) != beats_for(n_ch):
        raise ValueError(f"frame has {len(beats)} beats, expected {beats_for(n_ch)}")
    charges = np.zeros(n_ch, dtype=np.int64)
    stamps = np.zeros(n_ch, dtype=np.int64)
    hits = np.zeros(n_ch, dtype=bool)
    for beat, (tdata, tuser, tlast) in enumerate(beats):
        if (tuser >> 4) & CHANNEL_MASK != LANES * beat:
            raise ValueError(f"beat {beat} carries channel {(tuser >> 4) & CHANNEL_MASK}")
        if tlast != (beat == len(beats) - 1):
            raise ValueError(f"tlast {tlast} on beat {beat}")
        for lane in range(LANES):
            channel = LANES * beat + lane
            word = (tdata >> (32 * lane)) & 0xFFFFFFFF
            if channel >= n_ch:
                if word or (tuser >> lane) & 1:
                    raise ValueError(f"padding lane {lane} of beat {beat} is not zero")
                continue
            charges[channel] = word & CHARGE_MASK
            stamps[channel] = word >> 12
            hits[channel] = bool((tuser >> lane) & 1)
    return charges, stamps, hits


def without_tlast(beats):
    """Return the frame with tlast cleared on its last beat."""
    return [(tdata, tuser, 0) for tdata, tuser, _ in beats]


def truncated(beats, count):
    """Return the first count beats with an early tlast."""
    if not 1 <= count < len(beats):
        raise ValueError("count must leave the frame short")
    head = [(tdata, tuser, 0) for tdata, tuser, _ in beats[:count]]
    tdata, tuser, _ = head[-1]
    head[-1] = (tdata, tuser, 1)
    return head


def with_wrong_channel(beats, index, channel=None):
    """Return the frame with a wrong channel number on one beat (the next beat's by default)."""
    correct = LANES * index
    if channel is None:
        channel = correct + LANES
    # Refuse channel 0, because it starts a new frame instead of breaking order
    if channel == correct or channel & CHANNEL_MASK == 0:
        raise ValueError("wrong channel must differ from the beat's own and from 0")
    out = list(beats)
    tdata, tuser, tlast = out[index]
    out[index] = (tdata, (tuser & ~(CHANNEL_MASK << 4)) | ((channel & CHANNEL_MASK) << 4), tlast)
    return out


def cut_by_next(beats, count, next_beats):
    """Return the first count beats without tlast, then the whole next frame."""
    if not 1 <= count < len(beats):
        raise ValueError("count must leave the frame short")
    head = [(tdata, tuser, 0) for tdata, tuser, _ in beats[:count]]
    return head + list(next_beats)
