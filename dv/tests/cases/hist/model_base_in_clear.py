"""Bank base writes refused while a clear of the bank runs."""

import targets
from thy_hist_model import CLEAR_BYTES, CLEARING, DIRTY, PKG, REG

SEED = 373
BUILDS = ("small", "default", "wide")

# The stand-in design answers every write at once, so it cannot hold a B
EMULATE = False

WRITE_LATENCY = 300

# Cycles from the CLEAR write to the last W beat of the first burst, and from a burst's
# last W beat to that of the burst its B lets out, as seen in the trace
FIRST_BEAT = 20
ROUND_TRIP = WRITE_LATENCY + 18


def build(test):
    test.memory.update(write_latency=(WRITE_LATENCY, WRITE_LATENCY))

    # Keep the bank at one page, so its clear has only two round trips to predict
    done = test.configure(BANK_SIZE_LO=4096, BANK_SIZE_HI=0)
    moved = (test.regs["BANK1_BASE_LO"] + 0x10000) & 0xFFFFFFFF

    # Clear bank 1 alone, nothing else in flight and ENABLE at 0
    start = test.clear(done, (1,))
    bursts = test.size() // CLEAR_BYTES
    last = start + FIRST_BEAT + 7 * 16 + (bursts // 8 - 1) * ROUND_TRIP + WRITE_LATENCY
    test.note(f"clear of bank 1 at {start}, last B near {last}")

    # Write a new base early, in the middle, after the last AW and while only the last B is
    # out, which leaves a window of 16 cycles
    for at in (start + 100, start + 400, last - 100, last - 9):
        test.write(at, "BANK1_BASE_LO", moved)
        test.read(0, "BANK1_BASE_LO")
        test.wait_state(0, 1, CLEARING, 10, wait=False)

    # Take a base write once the bank is clean, which makes it dirty
    test.wait_clean(last + 20, (1,))
    test.read(0, "STATUS")
    test.set(0, "BANK1_BASE_LO", moved)
    test.wait_state(0, 1, DIRTY, 10, wait=False)

    # Try ENABLE naming bank 1, refused on the BANK rule alone
    test.enable(0, 1)

    # Keep the planned CTRL at its reset value, because the refused write changed nothing
    test.ctrl = (0, 0, 0, 0)
    test.read(0, "STATUS")
    test.read(0, "CTRL")

    # Clear bank 1 at its new base and run a frame in it
    test.clear(0, (1,))
    cycle = test.enable(test.wait_clean(0, (1,)), 1) + 2
    end = test.traffic(cycle, test.binned_words(100), gaps=(0, 2))
    test.close_frame(end + 300, 1)
    test.finish()


def measure(run, build, inputs):
    lines = [targets.closed_frames(run)]

    # Refused base writes while clearing, then one taken
    clear = next(access.cycle for access in inputs.accesses
                 if access.write and access.address == REG["CLEAR"])
    writes = [access for access in inputs.accesses if access.write
              and access.address == REG["BANK1_BASE_LO"] and access.cycle > clear]
    refused = [access.pslverr for access in writes]
    verdict = "PASS" if refused == [1, 1, 1, 1, 0] else "FAIL"
    lines.append(f"{verdict} BANK1_BASE_LO writes refused {refused}")

    # The refused ENABLE names the BANK rule alone
    bank_bit = 1 << PKG["STATUS_REFUSE_BANK"]
    rules = 0xF << PKG["STATUS_REFUSE_ALIGN"]
    enables = [access for access in inputs.accesses
               if access.write and access.address == REG["CTRL"] and access.data & 1]
    statuses = [access.rdata for access in inputs.accesses
                if not access.write and access.address == REG["STATUS"]
                and access.rdata & rules]
    verdict = ("PASS" if enables and enables[0].pslverr and statuses
               and statuses[0] & rules == bank_bit else "FAIL")
    lines.append(f"{verdict} first ENABLE of bank 1 refused with STATUS "
                 f"0x{statuses[0] if statuses else 0:08x}")

    clears = [clear for clear in run.clears if clear["bank"] == 1 and clear["end"] is not None]
    verdict = "PASS" if len(clears) == 2 and clears[0]["base"] != clears[1]["base"] else "FAIL"
    lines.append(f"{verdict} bank 1 cleared at " + ", ".join(
        f"0x{clear['base']:010x}" for clear in clears))
    return lines
