"""Table reload with events in flight, refused bursts and LOAD_REQ cleared in mid-burst."""

import thy_model

SEED = 111
SPACING = 300
CORR = 0x400000
OFFSET = 0x500000
CHANNEL = 0x600000


def burst_gap(length):
    return thy_model.axi_window(length) + 2


def build(test):
    params = test.params
    tables = test.tables
    test.sink(0, 1)
    side = test.geometry.side
    frames = iter(test.light_frames(40, p_compton=0.0,
                                    xy_box=(0.2 * side, 0.8 * side, 0.2 * side, 0.8 * side)))
    cycle = 20
    for _ in range(3):
        test.send(cycle, next(frames))
        cycle += SPACING

    # Queue a burst, stop a frame after eight beats and set LOAD_REQ
    burst = []
    for _ in range(5):
        burst += next(frames).beats()
    test.send(cycle, burst)
    stopped = next(frames).beats()
    start = cycle + len(burst)
    test.send(start, stopped[:8])
    request = test.apb_write(start + 9, "CTRL", 0x5)
    test.send(request + 30, stopped[8:])
    test.send(request + 60, next(frames))
    test.send(request + 200, next(frames))
    test.poll(request + 1, "STATUS", 0x1, 0x1)

    # Offer a write burst in the cycle before LOAD_READY rises
    rise = test.predict().load_ready_rise(request + 1)
    test.early = test.axi_write(rise - 1, CORR, [0x0101])
    cycle = rise - 1 + burst_gap(0)

    # Choose new correction and offset entries, one of them past the grid
    # Skip a frame whose cell is taken, so every entry moves one event only
    after = []
    cells = set()
    while len(after) < 6:
        frame = next(frames)
        cell = test.result(frame)[1].cell
        if cell not in cells:
            cells.add(cell)
            after.append(frame)
    results = [test.result(frame)[1] for frame in after]
    moves = [(1, 0), (0, -1), (None, None)]
    for result, (dx, dy) in zip(results[:3], moves):
        if dx is None:
            entry = 0x3F3F if tuple(result.point) != (params.grid - 1, params.grid - 1) else 0
        else:
            # Step the other way where the grid edge would swallow the move
            gx = min(max(result.point[0] + dx, 0), params.grid - 1)
            gy = min(max(result.point[1] + dy, 0), params.grid - 1)
            if (gx, gy) == tuple(result.point):
                gx = min(max(result.point[0] - dx, 0), params.grid - 1)
                gy = min(max(result.point[1] - dy, 0), params.grid - 1)
            entry = (gy << 8) | gx
        index = result.cell[1] * 64 + result.cell[0]

        # Set bits outside the fields, which the table must drop
        test.axi_write(cycle, CORR + 8 * index, [entry | 0xFFFF_0000_00C0_C000])
        test.axi_read(cycle + burst_gap(0), CORR + 8 * index, 0)
        cycle += 2 * burst_gap(0)
    for number, result in enumerate(results[3:]):
        test.axi_write(cycle, OFFSET + 8 * result.nearest, [(1000 * (number + 1)) & 0xFFFF])
        cycle += burst_gap(0)
    base = results[4].nearest - results[4].nearest % 32
    words = [int(value) & 0xFFFF for value in test.rng.integers(-3000, 3001, 32)]
    test.axi_write(cycle, OFFSET + 8 * base, words)
    test.axi_read(cycle + burst_gap(31), OFFSET + 8 * base, 31)
    cycle += burst_gap(31) * 2

    # Refuse every unsupported burst in load mode and change nothing
    restore = CORR + 8 * (results[0].cell[1] * 64 + results[0].cell[0])
    refused = [(0x700000, 0, 1, 3), (restore, 0, 1, 2), (restore, 0, 0, 3), (CORR + 0xFF8, 1, 1, 3),
               (restore + 4, 0, 1, 3), (CHANNEL + 8 * (params.n_ch - 1), 1, 1, 3)]
    for address, length, burst_type, size in refused:
        test.axi_write(cycle, address, [0x0505] * (length + 1), burst=burst_type, size=size,
                       response=thy_model.SLVERR)
        cycle += burst_gap(length)
    test.axi_read(cycle, 0x7F0000, 1, response=thy_model.SLVERR)
    cycle += burst_gap(1)

    # Clear LOAD_REQ while a long burst is in progress
    last = results[5].nearest - results[5].nearest % 64
    words = [int(value) & 0xFFFF for value in test.rng.integers(-3000, 3001, 64)]
    test.long_burst = test.axi_write(cycle, OFFSET + 8 * last, words)
    clear = test.apb_write(cycle + 1, "CTRL", 0x1)
    test.apb_read(clear + 4, "STATUS", 0xF)
    test.apb_read(clear + 4, "CTRL", 0x1)
    cycle += burst_gap(63) + 10

    # Refuse a write outside load mode, then send the events
    test.axi_write(cycle, CORR, [0x0303], response=thy_model.SLVERR)
    test.axi_read(cycle + burst_gap(0), CORR, 0, response=thy_model.SLVERR)
    cycle += 2 * burst_gap(0) + 10
    test.apb_read(cycle, "STATUS", 0x6)
    cycle += 20
    for frame in after:
        test.send(cycle, frame)
        cycle += SPACING
    test.after = after
    test.old = results
    test.end(cycle + 200)


def check(test, run):
    outcomes = [frame.outcome for frame in run.frames]
    if outcomes[8] != "dropped load (abort)" or outcomes[9:11] != ["dropped load"] * 2:
        raise AssertionError(f"load gate outcomes not as intended: {outcomes[:12]}")
    if outcomes[:8] != ["output"] * 8 or run.counters["CNT_DROP_LOAD"] != 3:
        raise AssertionError("events in flight did not finish under the load gate")
    if test.early.note != "load mode":
        raise AssertionError("the early burst was not refused for load mode")

    # The events after the load must see the new tables
    records = run.records[-len(test.after):]
    for event, old in zip(records[:3], test.old[:3]):
        if event.search.point == old.point:
            raise AssertionError("a reloaded correction entry was not used")
    test.note(f"LOAD_READY rose in cycle {test.early.cycle + 1}, long burst from cycle "
              f"{test.long_burst.cycle}")
