"""Largest DELAY the opener rule allows."""

SEED = 18
TICK = 16
WINDOW = 100
LATE_LIMIT = 4096
LAG = 4000


def build(test):
    n = test.build.n_streams
    delay = test.build.largest_delay(WINDOW)
    cycle = test.start(TICK=TICK, WINDOW=WINDOW, DELAY=delay, LATE_LIMIT=LATE_LIMIT, LEAD=4096)
    time = test.now(cycle) - LAG
    count = 3 * (delay + WINDOW) // (WINDOW + 1)
    for number in range(count):
        at = test.cycle_at(time + LAG, cycle)
        test.single(at, number % n, time=time)
        time += WINDOW + 1
    test.finish(test.cycle_at(time + LAG, cycle) + 20)
    test.note(f"DELAY {delay}, {count} singles, openers waiting at most "
              f"{-(-(delay + WINDOW + 1) // (WINDOW + 1)) + 1}")


def check(test, run):
    delayed = [g for s in run.sessions for g in s.closed[1] if g.size == 2]
    assert len(delayed) > len(test.streams) // 2, len(delayed)
