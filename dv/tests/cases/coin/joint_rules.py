"""Joint configuration rules at enable."""

SEED = 14
LAG = 150000


def pairs(test, cycle, count=4):
    n = test.build.n_streams
    for step in range(count):
        time = test.now(cycle) - LAG
        test.single(cycle, step % n, time=time)
        test.single(cycle + 3, (step + 1) % n, time=time + 70)
        cycle += 60
    return cycle


def build(test):
    build_ = test.build
    cycle = test.start(WINDOW=100, DELAY=150)
    cycle = pairs(test, cycle)

    # Window first, through a state that breaks DELAY > WINDOW
    wide = 1000
    delay = min(5000, build_.largest_delay(wide))
    cycle = test.reconfigure(cycle, WINDOW=wide, DELAY=delay)
    cycle = pairs(test, cycle)

    # Delay first, then window
    cycle = test.reconfigure(cycle, DELAY=150, WINDOW=100)
    cycle = pairs(test, cycle)
    after = test.quiesce(cycle)

    # Each rule failing alone, then all five, with the STATUS bits read back each time
    legal = {"WINDOW": 100, "DELAY": 150, "LATE_LIMIT": 262144, "LEAD": 4096, "TICK": 128,
             "POLICY": 0}
    failing = [
        {"DELAY": 100},
        {"DELAY": build_.largest_delay(100) + 1},
        {"LATE_LIMIT": (1 << 19) - 4096},
        {"TICK": 0},
        {"POLICY": 3},
        {"DELAY": 50, "LATE_LIMIT": 0xFFFFF, "LEAD": 0xFFFFF, "TICK": 0, "POLICY": 3},
    ]
    for change in failing:
        after = test.configure(after, **legal)
        after = test.configure(after, **change)
        after = test.write(after, "CTRL", 3)
        after = test.read(after, "STATUS")
        after = test.read(after, "CTRL")

        # A legal enable clears the bits again, and the block is still idle after it
        after = test.configure(after, **legal)
        after = test.write(after, "CTRL", 1)
        after = test.read(after, "STATUS")
        after = test.write(after, "CTRL", 0)

    # At the rules' edges the enable passes and clears the bits
    after = test.configure(after, **legal)
    after = test.configure(after, DELAY=build_.largest_delay(100),
                           LATE_LIMIT=(1 << 19) - 4096 - 1)
    after = test.write(after, "CTRL", 1)
    test.read(after, "STATUS")
    cycle = pairs(test, after + 4)

    # A refused enable takes no snapshot
    after = test.quiesce(cycle)
    after = test.write(after, "CTRL", 2)
    after = test.read(after, "CNT_TAKEN")
    test.single(after + 2, 0, lag=1000)
    after = test.configure(after + 10, TICK=0)
    after = test.write(after, "CTRL", 3)
    after = test.read(after, "CNT_TAKEN")
    after = test.configure(after, TICK=128)
    test.end(after + 20)


def check(test, run):
    refused = [a for a in run.accesses if a.write and a.expect_err == 1]
    assert len(refused) == 7, f"{len(refused)} refused writes"
