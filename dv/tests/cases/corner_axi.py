"""Load port handshakes: W gaps, B and R stalls, partial strobes, AW and AR together."""

import thy_model

SEED = 131
SPACING = 300
STALL_PERCENT = 50
STALL_SEED = 2024
OFFSET = 0x500000
STROBES = [0x5A, 0x0F, 0x81, 0xF0, 0x3C, 0x01, 0xC1, 0xA5]


def burst_gap(*lengths):
    return sum(thy_model.axi_window(length) + 2 for length in lengths)


def build(test):
    params = test.params
    stride = params.pat_stride
    side = test.geometry.side
    test.sink(0, 1)
    frames = test.light_frames(4, p_compton=0.0,
                               xy_box=(0.25 * side, 0.75 * side, 0.25 * side, 0.75 * side))
    old = [test.result(frame)[1] for frame in frames]
    if len({result.nearest for result in old}) != len(old):
        raise RuntimeError("two events share a nearest pattern")

    # Enter load mode with the stall generator running
    request = test.apb_write(20, "CTRL", 0x5)
    cycle = test.poll(request + 1, "STATUS", 0x1, 0x1) + 4
    test.axi_stall(cycle, STALL_PERCENT, STALL_SEED)

    # Overwrite the nearest pattern of event 0 under byte strobes, padding included
    base = old[0].nearest * stride
    words = [0xFFFF_FFFF_FFFF_FFFF] * (stride // 8)
    strobes = [STROBES[beat % len(STROBES)] for beat in range(stride // 8)]
    test.axi_write(cycle, base, words, identifier=3, strobes=strobes)
    cycle += burst_gap(len(words) - 1)
    test.axi_read(cycle, base, len(words) - 1, identifier=5)
    cycle += burst_gap(len(words) - 1)

    # Write single words of event 1's pattern, one with every strobe low
    base = old[1].nearest * stride
    for beat, strobe in enumerate((0xFF, 0x00, 0x3C)):
        test.axi_write(cycle, base + 8 * beat, [0xF0E1_D2C3_B4A5_9687], identifier=beat,
                       strobes=[strobe])
        cycle += burst_gap(0)
    test.axi_read(cycle, base, 2, identifier=9)
    cycle += burst_gap(2)

    # Write the last word of pattern 0, where any padding sits
    last = stride - 8
    test.axi_write(cycle, last, [0x7F7F_7F7F_7F7F_7F7F], strobes=[0xC3])
    cycle += burst_gap(0)
    test.axi_read(cycle, last, 0)
    cycle += burst_gap(0)

    # Move the time offset of event 3 by its high byte only
    test.axi_write(cycle, OFFSET + 8 * old[3].nearest, [0x1234_5678_9ABC_0A00], strobes=[0x02])
    cycle += burst_gap(0)

    # Offer AW and AR together, the read must see the merged write
    base = old[2].nearest * stride
    test.axi_write(cycle, base, [0xFFFF_FFFF_FFFF_FFFF], identifier=6, strobes=[0x99])
    test.axi_read(cycle, base, 0, identifier=7)
    cycle += burst_gap(0, 0)
    test.axi_read(cycle, base + 8, 3, identifier=2)
    test.axi_write(cycle, base + 8, [0xEEEE_EEEE_EEEE_EEEE] * 4, identifier=1,
                   strobes=[0x0F, 0xF0, 0x66, 0xFF])
    cycle += burst_gap(3, 3)

    # Leave load mode once the last burst is over
    test.apb_write(cycle, "CTRL", 0x1)
    cycle += 10
    test.apb_read(cycle, "STATUS", 0x6)
    cycle += 10

    # Refuse stalled bursts outside load mode, alone and together
    test.axi_write(cycle, base, [0] * 4, identifier=4, response=thy_model.SLVERR)
    cycle += burst_gap(3)
    test.axi_read(cycle, base, 3, identifier=8, response=thy_model.SLVERR)
    cycle += burst_gap(3)
    test.axi_write(cycle, base, [0] * 2, identifier=10, response=thy_model.SLVERR)
    test.axi_read(cycle, base, 1, identifier=11, response=thy_model.SLVERR)
    cycle += burst_gap(1, 1)
    test.axi_stall(cycle, 0, 0)
    test.apb_read(cycle, "STATUS", 0x6)
    cycle += 20

    # Send the events over the new tables
    for frame in frames:
        test.send(cycle, frame)
        cycle += SPACING
    test.frames = frames
    test.old = old
    test.end(cycle + 200)


def check(test, run):
    if [frame.outcome for frame in run.frames] != ["output"] * len(test.old):
        raise AssertionError("an event after the load was not output")
    notes = {command.note for command in test.commands if command.kind in ("AXIW", "AXIR")}
    if notes != {"accepted", "load mode"}:
        raise AssertionError(f"burst outcomes not as intended: {sorted(notes)}")

    # Events 0 to 2 lost their nearest pattern, event 3 its offset
    for event, old in zip(run.records[:3], test.old[:3]):
        if event.search.nearest == old.nearest:
            raise AssertionError("a rewritten library pattern is still the nearest")
    before, _ = test.result(test.frames[3])
    after = run.records[3]
    if after.search.nearest != test.old[3].nearest or (after.record ^ before) >> 32 & 0xFFFFF == 0:
        raise AssertionError("the rewritten time offset was not used")
    test.note(f"nearest patterns {[old.nearest for old in test.old]} moved to "
              f"{[event.search.nearest for event in run.records]}")
