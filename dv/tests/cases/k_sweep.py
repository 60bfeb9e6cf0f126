"""APPLY of every k code in mid-traffic."""

SEED = 108
BLOCK = 40


def build(test):
    peak = test.photopeak()
    test.configure(kcode=0, e_low=0, e_high=0xFFFFF)
    test.sink(0, 1)
    frames = test.light_frames(5 * BLOCK, scatter_fraction=0.2)
    cycles = test.poisson_cycles(len(frames), 320, 20)

    # Keep each block's first beat clear of the frame before it
    for first in range(BLOCK, len(frames), BLOCK):
        shortfall = test.params.beats + 20 - (cycles[first] - cycles[first - 1])
        if shortfall > 0:
            cycles[first:] = [cycle + shortfall for cycle in cycles[first:]]

    for number, (cycle, frame) in enumerate(zip(cycles, frames)):
        block, position = divmod(number, BLOCK)
        if block and position == 0:
            # Place the block's first beat at w + 2 (new set) or at w + 1 (old set)
            kcode = 7 if block == 4 else block
            e_low, e_high = (peak // 2, peak * 13 // 10) if block == 2 else (None, None)
            writes = 2 if e_low is None else 4
            access = cycle - 2 + block % 2
            planned = test.apply(access - 1 - 2 * (writes - 1), kcode=kcode, e_low=e_low,
                                 e_high=e_high)
            if planned != access:
                raise AssertionError("APPLY access not where the block needs it")
            test.apb_read(cycle + 20, "CFG_K")
            test.apb_read(cycle + 20, "ACTIVE")
        test.send(cycle, frame)
    test.end(cycles[-1] + 400)


def check(test, run):
    kcodes = [frame.config[1] for frame in run.frames]
    for block in range(1, 5):
        first = block * BLOCK
        expected = min(block, 4)
        if block % 2:
            if kcodes[first] != kcodes[first - 1] or kcodes[first + 1] != expected:
                raise AssertionError(f"block {block} change point not one frame late")
        elif kcodes[first] != expected:
            raise AssertionError(f"block {block} does not start with k code {expected}")
    rejected = sum(frame.outcome == "energy reject" for frame in run.frames)
    test.note(f"k codes per frame start {kcodes[::BLOCK]}, {rejected} energy rejects")
