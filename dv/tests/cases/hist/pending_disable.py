"""A pending swap cancelled by clearing ENABLE, then clear and enable each way."""

import targets

SEED = 227


def build(test):
    cycle = test.start()
    words = test.binned_words(90)
    end = test.traffic(cycle, words[:20], gaps=(1, 3))

    # Swap to bank 1, then ask again while bank 0 is only closed
    done = test.swap(end + 20)
    test.wait_closed(done, 0)
    at = test.apb_free + 10
    test.frame(at)
    test.traffic(at + 5, words[20:30])
    test.frame(at + 30)
    test.note(f"pending swap from {at}, overrun at {at + 30}")

    # Cancel it by clearing ENABLE, and pulse frame while disabled
    done = test.disable(at + 60)
    test.frame(done + 5)
    test.frame(done + 9)
    test.wait_closed(done + 10, 1)

    # Clear both and enable bank 1, then clear bank 1 again and enable bank 0
    for bank, banks in ((1, (0, 1)), (0, (1,))):
        done = test.clear(test.apb_free + 20, banks)
        test.wait_clean(done, banks)
        cycle = test.enable(test.apb_free, bank) + 2
        start = 30 + 30 * bank
        end = test.traffic(cycle, words[start:start + 30], gaps=(0, 2))
        test.disable(end + 100)
        test.wait_closed(0, bank)
    test.snapshot(0)
    test.read(0, "STATUS")
    test.read_counters(0)
    test.finish()


def measure(run, build, inputs):
    return [targets.closed_frames(run)]
