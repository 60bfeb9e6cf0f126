"""Orphan beats while disabled, in load mode and with the queue full."""

SEED = 123
QUEUE = 16
GAP = 40


def build(test):
    params = test.params
    beats = params.beats
    side = test.geometry.side
    frames = iter(test.light_frames(60, p_compton=0.0,
                                    xy_box=(0.2 * side, 0.8 * side, 0.2 * side, 0.8 * side)))
    test.sink(0, 1)
    test.orphans = []
    test.silent = []

    def orphan(cycle, label, run=1, tlast=True):
        """Send ``run`` beats of a frame from beat 1 on, the last with ``tlast``."""
        chosen = next(frames).beats()[1:1 + run]
        tdata, tuser, _ = chosen[-1]
        chosen[-1] = (tdata, tuser, int(tlast))
        test.orphans.append((label, cycle))
        return test.send(cycle, chosen) + GAP

    def far_channel(cycle, label, channel):
        tdata, tuser, _ = next(frames).beats()[0]
        tuser = (tuser & 0xF) | (channel << 4)
        test.orphans.append((label, cycle))
        return test.send(cycle, [(tdata, tuser, 1)]) + GAP

    # Orphans on an enabled, idle block
    cycle = orphan(20, "enabled", 3)
    cycle = test.send(cycle, next(frames)) + GAP

    # Orphans while disabled
    cycle = test.apply(cycle, enable=0) + 2
    cycle = orphan(cycle, "disabled")
    cycle = orphan(cycle, "disabled, run without tlast", 4, tlast=False)
    cycle = test.send(cycle, next(frames)) + GAP
    cycle = far_channel(cycle, "disabled, channel 255", 0xFF)
    cycle = far_channel(cycle, "disabled, channel past the frame", 4 * beats)

    # Beats after a dropped frame without tlast are consumed silently
    cut = next(frames).beats()[:3]
    cycle = test.send(cycle, cut)
    tdata, tuser, _ = next(frames).beats()[5]
    test.silent.append(cycle)
    cycle = test.send(cycle + 5, [(tdata, tuser, 1)]) + GAP
    cycle = orphan(cycle, "disabled, after a dropped frame")
    cycle = test.apply(cycle, enable=1) + 2 + GAP
    cycle = test.send(cycle, next(frames)) + GAP

    # Orphans in load mode
    cycle = test.apb_write(cycle, "CTRL", 0x5) + 1
    cycle = orphan(cycle, "load mode", 2)
    cycle = test.send(cycle, next(frames)) + GAP
    cycle = orphan(cycle, "load mode, after a dropped frame")
    cycle = test.apb_write(cycle, "CTRL", 0x1) + 1 + GAP
    cycle = test.send(cycle, next(frames)) + GAP

    # Hold every credit and fill the queue
    test.sink(cycle, 0)
    reopen = test.add(cycle + 20000, "SINK", 1)
    for _ in range(4):
        cycle = test.send(cycle, next(frames))
    timeline = test.predict().timeline
    held = next(t for t in range(cycle, len(timeline)) if timeline[t][1] == 4)
    start = max(cycle, held + 10)
    for _ in range(QUEUE - timeline[start][0]):
        start = test.send(start, next(frames))
    cycle = start
    test.full_from = cycle

    # Orphans with the queue full, with the gate set and the block disabled as well
    cycle = orphan(cycle + GAP, "queue full", 3)
    cycle = test.send(cycle, next(frames)) + GAP
    cycle = orphan(cycle, "queue full, after a dropped frame")
    cycle = test.apb_write(cycle, "CTRL", 0x6) + 2
    cycle = orphan(cycle, "queue full, load mode, disabled", 2)
    cycle = test.send(cycle, next(frames)) + GAP
    cycle = test.apb_write(cycle, "CTRL", 0x3) + 2
    test.full_until = cycle
    reopen.cycle = cycle + GAP
    cycle = orphan(reopen.cycle + 2 * params.ii, "queue draining")
    cycle = test.send(cycle, next(frames))
    test.end(cycle + 400)


def check(test, run):
    by_first = {frame.first: frame for frame in run.frames}
    for label, cycle in test.orphans:
        frame = by_first.get(cycle)
        if frame is None or frame.outcome != "order (orphan)":
            raise AssertionError(f"orphan '{label}' at {cycle} is not an order error")
        if label.startswith("queue full") and run.timeline[cycle][0] != QUEUE:
            raise AssertionError(f"orphan '{label}' at {cycle} does not meet a full queue")
    for cycle in test.silent:
        if any(cycle <= frame.first <= cycle + 5 and frame.outcome == "order (orphan)"
               for frame in run.frames):
            raise AssertionError(f"beat after the dropped frame at {cycle} counted")
    order = run.counters["CNT_ERR_ORDER"]
    if order != len(test.orphans):
        raise AssertionError(f"{order} order errors, {len(test.orphans)} orphans sent")
    drops = {name: run.counters[name] for name in
             ("CNT_DROP_FULL", "CNT_DROP_LOAD", "CNT_DROP_DISABLED")}
    test.note(f"{order} orphans, drops {drops}")
