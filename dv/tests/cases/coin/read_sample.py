"""STATUS reads next to ignored syncs, one sync in the read's setup cycle."""

SEED = 41


def build(test):
    after = test.start()

    # Place an ignored sync one, two and three cycles before a read's access
    for gap in (1, 2, 3):
        read = test.read(after + 5, "STATUS")
        test.sync(read - gap, ignored=True)
        after = test.read(read, "STATUS")
        after = test.write(after, "STATUS", 0x4)
        after = test.read(after, "STATUS")

    # Clear the flag and raise it again in the next read's setup cycle
    after = test.write(after + 3, "STATUS", 0x4)
    test.sync(after, ignored=True)
    after = test.read(after, "STATUS")
    test.finish(after + 20)
