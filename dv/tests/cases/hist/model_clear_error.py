"""An error on the first burst of a clear whose later responses are held."""

import targets
from thy_hist_model import CLEAN, CLEARING, CLEAR_BYTES, DIRTY, PKG, REG

SEED = 367
BUILDS = ("small", "default", "wide")

# The stand-in design returns no error response
EMULATE = False

WRITE_LATENCY = 200

# Cycles from the CLEAR write to the B of the first burst, as seen in the trace
FIRST_B = 220


def build(test):
    test.memory.update(write_latency=(WRITE_LATENCY, WRITE_LATENCY))
    done = test.configure()
    base = test.base(0)

    # Answer the first burst of bank 0 with SLVERR, and only in the first clear
    test.errors.append(("B", 0, done + 100, base, base + CLEAR_BYTES))
    start = test.clear(done, (0,))
    error = start + FIRST_B
    test.note(f"clear of bank 0 at {start}, SLVERR on its first B near {error}")

    # Try the clear again while the rest of the responses are out
    test.wait_state(error + 20, 0, CLEARING, 10, wait=False)
    test.clear(0, (0,))
    test.read(0, "STATUS")
    test.clear(error + WRITE_LATENCY, (0,))
    test.wait_state(0, 0, CLEARING, 10, wait=False)

    # Read the error flag and the counters once the bank is dirty
    limit = test.clear_cycles()
    test.wait_state(0, 0, DIRTY, limit, wait=limit)
    test.read(0, "STATUS")
    test.snapshot(0)
    test.read_counters(0, banks=())
    test.read(0, "IRQ_STATUS")

    # Clear again without errors and run a frame in bank 0
    test.clear(0)
    cycle = test.enable(test.wait_clean(0), 0) + 2
    end = test.traffic(cycle, test.binned_words(100), gaps=(0, 2))
    test.close_frame(end + 300, 0)
    test.finish()


def measure(run, build, inputs):
    lines = [targets.closed_frames(run)]

    # The failed clear ends no sooner than its last burst's B
    failed = [clear for clear in run.clears if clear["state"] == DIRTY]
    clean = [clear for clear in run.clears if clear["state"] == CLEAN]
    if failed:
        clear = failed[0]
        bursts = clear["size"] // CLEAR_BYTES
        least = bursts * 16 + WRITE_LATENCY
        took = clear["end"] - clear["start"]
        verdict = "PASS" if len(failed) == 1 and took >= least and clean else "FAIL"
        lines.append(f"{verdict} failed clear of bank 0 took {took} cycles, at least {least}, "
                     f"then {len(clean)} clean clears")
    else:
        lines.append("FAIL no clear ended with an error")

    # Refused retries, the error flag once dirty and no protocol error
    status = REG["STATUS"]
    retries = [access for access in inputs.accesses
               if access.write and access.address == REG["CLEAR"]]
    refused = sum(1 for access in retries if access.pslverr)
    flagged = [access for access in inputs.accesses if not access.write
               and access.address == status and (access.rdata >> 4 & 7) == DIRTY]
    error_bit = PKG["STATUS_ERROR0"]
    verdict = ("PASS" if refused == 2 and flagged
               and all(access.rdata >> error_bit & 1 for access in flagged) else "FAIL")
    lines.append(f"{verdict} {refused} of {len(retries)} CLEAR writes refused, error flag in "
                 f"{len(flagged)} reads of the dirty bank")
    protocol = targets.counter_reads(inputs, "PROTOCOL_ERRORS")
    clear_errors = targets.counter_reads(inputs, "CLEAR_ERRORS")
    verdict = "PASS" if protocol and not any(protocol) and clear_errors[:1] == [1] else "FAIL"
    lines.append(f"{verdict} CNT_PROTOCOL_ERRORS read {protocol}, CNT_CLEAR_ERRORS read "
                 f"{clear_errors}")
    return lines
