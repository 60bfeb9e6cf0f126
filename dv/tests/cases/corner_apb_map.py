"""Register map edges: unmapped addresses and writes to read-only registers."""

from thy_model import AUTO, REG

SEED = 137


def build(test):
    test.sink(0, 1)
    cycle = 20

    # Read every word of the low map, mapped or not
    for address in list(range(0x000, 0x100, 4)) + [0x100, 0x3FC, 0x7F0, 0xFFC]:
        test.add(cycle, "APBR", address, AUTO)
        cycle = test._apb_cycle(cycle) + 1

    # Write read-only and unmapped words, then read them back unchanged
    for address in (REG["ID"], REG["PARAM"], REG["STATUS"], REG["ACTIVE"], REG["CNT_ACCEPTED"], 0x020, 0xFFC):
        test.add(cycle, "APBW", address, 0xFFFF_FFFF)
        cycle = test._apb_cycle(cycle) + 1
        test.add(cycle, "APBR", address, AUTO)
        cycle = test._apb_cycle(cycle) + 1

    # Events still flow afterwards
    for frame in test.light_frames(4):
        test.send(cycle, frame)
        cycle += 400
    test.end(cycle + 400)
