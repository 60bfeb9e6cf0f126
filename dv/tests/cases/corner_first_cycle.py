"""Transfers offered in the first cycle after each reset."""

import thy_model

SEED = 124
SPACING = 300
LENGTH = 4
CHANNEL = 0x600000
CORR = 0x400000


def settle(cycle):
    """Return a cycle clear of a refused burst started in ``cycle``."""
    return cycle + thy_model.axi_window(1) + 4


def build(test):
    params = test.params
    side = test.geometry.side
    frames = iter(test.light_frames(60, p_compton=0.0,
                                    xy_box=(0.2 * side, 0.8 * side, 0.2 * side, 0.8 * side)))
    test.sink(0, 1)
    test.firsts = []

    def single(frame, last=1):
        tdata, tuser, _ = frame.beats()[0]
        return [(tdata, tuser, last)]

    def reset(cycle):
        test.reset(cycle, LENGTH)
        test.firsts.append(cycle + LENGTH)
        return cycle + LENGTH

    def traffic(cycle, count):
        for _ in range(count):
            test.send(cycle, next(frames))
            cycle += SPACING
        return cycle

    cycle = traffic(20, 2)

    # Quiet reset, then APPLY and a first beat in the first cycle
    first = reset(cycle)
    if test.apply(first, enable=1) != first + 1:
        raise AssertionError("APB write in the first cycle not taken one cycle later")
    test.send(first, single(next(frames)))
    test.send(first + 2, single(next(frames)))
    test.probe = first + 3
    cycle = traffic(first + 3, 2)

    # Quiet reset, then a write burst, a shadow write and a frame in the first cycle
    first = reset(cycle)
    test.apb_write(first, "CFG_K", 4)
    test.axi_write(first, CHANNEL, [1 << 32], response=thy_model.SLVERR)
    test.send(first, next(frames))
    cycle = test.apply(settle(first), enable=1) + 2
    test.apb_read(cycle, "ACTIVE")
    cycle = traffic(cycle + 10, 2)

    # Reset a frame after six beats with an event in its pass, then a read burst
    test.send(cycle - 150, next(frames))
    cut = next(frames).beats()
    test.send(cycle, cut[:6])
    first = reset(cycle + 6)
    test.apb_read(first, "ID")
    test.axi_read(first, CORR, 1, response=thy_model.SLVERR)
    test.send(first, cut[6:])
    cycle = test.apply(settle(first), enable=1) + 2
    cycle = traffic(cycle + 10, 2)

    # Reset with records waiting on a stalled sink, then every port at once
    test.sink(cycle, 0)
    cycle = traffic(cycle, 3)
    cut = next(frames).beats()
    test.send(cycle, cut[:3])
    first = reset(cycle + 3)
    test.sink(first, 1)
    test.apb_write(first, "CTRL", 0x3)
    test.axi_write(first, CORR, [0x0101, 0x0202], response=thy_model.SLVERR)
    test.send(first, cut[3:])
    cycle = traffic(settle(first), 2)

    # Reset in mid-pass with a read burst and a new frame's first beat
    test.send(cycle - SPACING + 60, next(frames))
    first = reset(cycle - SPACING + 60 + params.beats + 40)
    test.apb_read(first, "STATUS")
    test.axi_read(first, CHANNEL, 0, response=thy_model.SLVERR)
    test.send(first, next(frames))
    cycle = test.apply(settle(first), enable=1) + 2
    cycle = traffic(cycle + 10, 3)
    test.end(cycle)


def check(test, run):
    by_first = {frame.first: frame for frame in run.frames}
    taken = {command.done for command in test.commands if command.kind == "BEAT"}
    for first in test.firsts:
        if first + 1 not in taken:
            raise AssertionError(f"no beat taken in cycle {first + 1}, after the reset")
        for command in test.commands:
            if command.cycle == first and command.kind in ("APBW", "APBR", "AXIW", "AXIR") \
                    and command.done != first + 1:
                raise AssertionError(f"{command.kind} from cycle {first} taken in {command.done}")
    if by_first[test.probe].outcome != "output":
        raise AssertionError("the frame two cycles after APPLY did not see the new set")
    outcomes = [frame.outcome for frame in run.frames]
    test.note(f"resets released in {test.firsts}, outcomes {sorted(set(outcomes))}")
