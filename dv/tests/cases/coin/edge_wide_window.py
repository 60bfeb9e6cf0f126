"""Widest window and delay, with DT at its largest magnitudes."""

import thy_coin_model as model

SEED = 47
WINDOW = 0xFFFF
TICK = 255
LATE_LIMIT = 60000
LAG = 50000
POLICY_ALL_PAIRS = 1
HALF = 0x8000


def build(test):
    n = test.build.n_streams
    high, low, middle = n - 1, 0, n // 2
    delay = test.build.largest_delay(WINDOW)
    cycle = test.start(WINDOW=WINDOW, DELAY=delay, TICK=TICK, LATE_LIMIT=LATE_LIMIT,
                       POLICY=POLICY_ALL_PAIRS)
    base = test.now(cycle) - LAG + 20 * TICK
    spacing = 2 * WINDOW + 2
    singles = []

    # Pair singles at the window's edge and at DT = +-2**15, then open a group one LSB past it
    prompts = [(high, low, WINDOW), (low, high, WINDOW), (high, low, HALF), (low, high, HALF),
               (high, low, HALF + 1)]
    for number, (first, second, offset) in enumerate(prompts):
        time = base + number * spacing
        singles.append((time, first))
        singles.append((time + offset, second))
        if offset == WINDOW:
            singles.append((time + WINDOW + 1, middle if number == 0 else low))

    # Place delayed members at both ends of the first two openers' windows and one LSB outside
    first, second = base, base + spacing
    singles += [(first + delay, low), (first + delay + WINDOW, low)]
    singles += [(second + delay - 1, high), (second + delay + WINDOW, high),
                (second + delay + WINDOW + 1, middle)]

    # Place delayed members at DT = -2**15 and +2**15
    singles += [(base + 2 * spacing + delay + HALF, low), (base + 3 * spacing + delay + HALF, high)]

    # Take in time order, at most one a cycle, so every stream stays in order
    last = cycle
    for time, stream in sorted(singles):
        last = max(last + 1, test.cycle_at(time + LAG, cycle))
        test.single(last, stream, time=time, **test.random_payload())
    test.note(f"DELAY {delay}, {len(singles)} singles")
    test.finish(last + 20, limit=test.drain_cycles() + 4000)


def check(test, run):
    dts = {}
    for kind in (0, 1):
        dts[kind] = {model.record_fields(record.word)["dt"] for record in run.records[kind]}
    for value in (WINDOW, -WINDOW, HALF, -HALF, -HALF - 1):
        assert value in dts[0], f"no prompt record with DT {value}: {sorted(dts[0])}"
    for value in (-WINDOW, WINDOW, HALF, -HALF):
        assert value in dts[1], f"no delayed record with DT {value}: {sorted(dts[1])}"
    test.note(f"prompt DT {sorted(dts[0])}, delayed DT {sorted(dts[1])}")
