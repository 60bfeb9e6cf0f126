Coincidence processor microarchitecture
=======================================

``thy_coin_top`` is a chain of six units joined by SystemVerilog interfaces.
Singles pass from ``thy_coin_in`` through the per-stream regions of
``thy_coin_store`` into the merge tree of ``thy_coin_merge``, which feeds
``thy_coin_prompt`` and ``thy_coin_delay`` in the same cycle. Each of the two
owns a ``thy_coin_pairs`` that turns closed groups into records, and
``thy_coin_ctrl`` queues the records and holds the registers, the time base
and the counters.

======================= =====================================================
Interface               Contract
======================= =====================================================
``thy_coin_cfg_if``     Ctrl to all, registered. ``floor_time`` is
                        ``now - LATE_LIMIT - P_WAIT*TICK`` one tick behind,
                        and exact after a sync. ``reload`` is a pulse.
``thy_coin_store_if``   In to store. Written in the cycle presented unless
                        ``full``, which counts the write from the next cycle.
``thy_coin_leaf_if``    Store to merge. ``valid``, ``key`` and ``bound`` are
                        registers, and ``pop`` comes back in the same cycle.
``thy_coin_payload_if`` Merge to store. A read in ``x`` returns ``data`` and
                        frees the slot in ``x + 1``.
``thy_coin_merged_if``  Merge to prompt and delay, registered. A single is
                        taken when ``valid`` and both readies are high, and
                        neither ready depends on the other.
``thy_coin_opener_if``  Prompt to delay, in the take cycle of each opener.
``thy_coin_group_if``   Prompt or delay to its pair unit. Held stable until
                        ``ready``, which comes from registers.
``thy_coin_accept_if``  Pair unit to ctrl, answered in the next cycle.
``thy_coin_record_if``  Pair unit to ctrl, from flops. ``ready`` comes from
                        the FIFO level and the turn, never from the sink.
``thy_coin_count_if``   All to ctrl. One-cycle strobes, and busy flags formed
                        from the registers of each unit only.
======================= =====================================================

Ports and arbiter
-----------------

Each port keeps two entries in flops, holding the 20-bit stamp, the two low
bits of the high part of the extended time, and the late and early flags
decided at the take. To extend a stamp, a port subtracts only the low 20 bits
and picks the high part from that of ``now`` plus one, zero or minus one.
Stage 1 registers the grant of ``thy_coin_arb`` together with the head entry
of the granted port, which the one-hot grant selects. Stage 2 restores the
high part and applies rules 1 to 5 of the coincidence processor
specification, section "Checks", with the last accepted time forwarded from
stage 3 for a single of the same stream. Stage 3 applies the region rule,
writes the store and strobes the verdict. A take reaches the store write after
3 to ``2*N_STREAMS + 2`` cycles (measured, 98 at the default build, where
``P_WAIT`` is 104).

The high part can be restored from two bits because ``now`` advances by at
most ``P_WAIT*TICK`` between the take and stage 2, which is far below
``2**20``. The high part of ``now`` has therefore moved by at most one since
the take, and the high part of the single lies between that of ``now`` minus
two and plus one. The order check compares on all 40 bits.

A sweep counter visits one stream per cycle and raises its last accepted time
to ``floor_time`` when it lies below. This keeps the 40-bit order compare from
wrapping on a stream that stays idle. The raise decides no verdict, because a
single that is not late always lies above ``floor_time``. If you change the
port buffers, keep the wait from take to stage 2 well inside ``2**20 / TICK``
cycles.

Store and leaf buffers
----------------------

Stream ``s`` owns ``STREAM_DEPTH`` slots at address ``{s, slot}`` of the key
and payload RAMs, with a write pointer, a key read pointer and a held count
that falls at the payload read. Slots are reused in FIFO order, which works
because a stream's payload reads come in key order (``thy_coin_store_chk``
asserts it). A second ``thy_coin_arb`` fetches one key per cycle into a leaf
buffer of two keys per stream, and a read in flight counts as taken room. The
bound register shows the leaf head, or the floor when the leaf is empty. The
floor takes the time of each fetched key and of a key written into an empty
path (no unread key and no read in flight), and while the path is empty it
rises to ``floor_time``. Measured, a key reaches its leaf 3 cycles after the
write (up to ``N_STREAMS + 2`` under fetch contention), and ``floor_time``
reaches the bound of an idle stream in 1 cycle.

Merge tree and root
-------------------

The leaf buffers form level 0 in stream order, and the root is at level
``TREE_DEPTH``. Each node owns a two-entry output FIFO that is its parent's
input. A side shows its head time, or its bound when it is empty. The left head
goes when the right side is not earlier and the right head when it is earlier
than the left, which gives ties to the lower stream. A node pushes only when
its FIFO register shows room, to keep ready from rippling up the tree, and its
bound register holds the earlier side. A position with one child gets a node
with that child on both inputs. The output stage pops the root when its
registers show room, reads the payload and passes the key through a payload
stage into a three-entry output buffer. ``merged.bound`` registers the time of
the oldest key popped and not yet taken, else the time of the root's head, or
the root bound when the root is empty. Measured, a key takes ``TREE_DEPTH + 2``
cycles from its leaf to ``merged.valid``, a leaf bound ``TREE_DEPTH + 1`` to
``merged.bound``, and the root gives 1.000 keys a cycle.

Prompt, delay and pairs
-----------------------

The open prompt group lives in registers (window end, size, kept count and
``MAX_GROUP`` members). It closes when ``merged.bound`` or the presented single
lies after its window, before that single is taken. ``prompt_ready`` is low
only while a group of two or more is open and its pair unit is not ready.

The delayed unit keeps the four oldest openers in a line of registers with
their windows placed, and the rest in a flop queue that refills the line by one
per cycle. A single past the head's window closes it and is placed against the
next openers in the same cycle, which lets several close together. Only the
head can have members, and the extra lone closes are counted from an owed
counter in later cycles. ``delay_busy`` stays high until that counter is empty,
and the counts are exact at ``IDLE``. With one close per cycle the merge fell
to 0.78 singles per cycle at a mean spacing of 855 LSB, and the same-cycle
closes keep about 0.95 or above.

A pair unit has a group register, a lookup register that waits for the
acceptance answer, and a record register. It issues one pair per cycle (28
records on 28 cycles for an ``ALL_PAIRS`` group of 8, measured) and loads the
next group as the last pair issues. ``HIGHEST`` compares every pair of kept
energies at load, and ``KILL`` drops a multiple at hand-off. Measured, the
first record is valid 3 cycles after the close.

Ctrl and the output
-------------------

The output arbiter takes the two kinds in turn into a FIFO of four records. Its
``ready`` follows the FIFO level, not the sink, to keep ``m_axis_tready`` off
the stall paths of the pair units. A record taken in cycle ``x`` can leave from
``x + 1``, and when both kinds are valid one waits a cycle more. The
``floor_time`` margin is formed from the next register values, because a sync
can follow a ``LATE_LIMIT`` or ``TICK`` write in the next cycle.

Cycle budget
------------

A lone pair is slowest when its later single lies at the close, because that
key leaves the tree only once the bounds of the other streams pass it. Counted
from ``C0`` of the coincidence processor specification, section "Record
latency":

============================== ================== ======= ========
Step                           Cycles             Default Source
============================== ================== ======= ========
``floor_time`` passes close    ``P_WAIT + 1``     105     RTL
Leaf bounds pass close         1                  1       measured
Later key at ``merged.valid``  ``TREE_DEPTH + 2`` 8       measured
``merged.bound`` passes close  2                  2       RTL
First record valid             3                  3       measured
``m_axis_tvalid``              1                  1       measured
============================== ================== ======= ========

The total of ``P_WAIT + TREE_DEPTH + 10`` (120) is 14 cycles inside the bound
``C0 + LAT_FIXED + 2`` for this pair, with ``LAT_FIXED`` at 132. A single taken
before ``C0`` reaches its leaf within 101 cycles of its take without fetch
contention, which hides the port wait in the margin of the floors.

Memories
--------

The key RAM (extended time) and the payload RAM (position, DOI, energy) sit
behind ``thy_coin_ram_1r1w``. It keeps an array of up to 4,096 bits in flops
and builds a larger one from ASAP7 ``fakeregfile_128x64`` tiles (128 x 64
bits), ``ceil(WIDTH/64)`` across and ``ceil(DEPTH/128)`` down, and a registered
row select. A read takes one cycle either way. Everything else is flops, the
largest arrays being the port buffers (96 x 83 bits), the opener queue (60 x
104), the per-stream counters with their snapshot copies (192 x 32), the node
FIFOs (96 x 51) and the acceptance table (48 x 48).

============== =============== ==================== =======
RAM            Size (default)  Tiles                Owner
============== =============== ==================== =======
Key            1,536 x 40      1 across, 12 down    store
Payload        1,536 x 58      1 across, 12 down    store
Total                          24
============== =============== ==================== =======

Synthesis
---------

``make synth-coin`` synthesizes the default build with Yosys through the
OpenROAD flow and ``syn/config.mk``, times the netlist at the slow (WC) and
fast (BC) corners with ``syn/sta.tcl``, and prints the figures with
``syn/report.py``. It fails when a setup path at WC has negative slack. Set
``SYNTH_WORK`` to a build folder of your own, because the netlist and reports
go there (``results/asap7/thy_coin_top/base/1_2_yosys.v``, ``sta_coin/`` and
``report_thy_coin_top.txt``). A run takes about 40 minutes and 1.7 GB, most of
it in ABC.

============================== ============
Result at the default build    Figure
============================== ============
Cells                          323,258
Flip-flops                     48,647
``fakeregfile_128x64`` macros  24
Worst setup slack, WC          16.6 ps
Worst setup slack, BC          532.4 ps
Worst register path slack, WC  411.0 ps
============================== ============

The worst WC path is the APB read from ``paddr`` to ``prdata``. It is
combinational because ``pready`` is high in every access phase, so it has only
the 40 % of the period that the port delays leave. Before placement the
fan-out of ``paddr[2]`` into the read decoders is a chain of twelve buffers
(about 700 ps), which layout would replace with a buffer tree. The worst
register path runs from the key fetch arbiter of the store through the key RAM
read address. Hold slack at BC is negative before clock-tree synthesis (down to
-21.6 ps) and is left to the hold repair of layout. Note that the default build
has not been laid out.

Reset and reload
----------------

Reset clears all control registers, the floors, bounds, last accepted times
and arbiters (stream 0 first) included. Data registers and RAMs are not reset
and are read only under a valid or held bit. ``s_axis_tready``, ``pready`` and
``m_axis_tvalid`` are gated with ``rst_n``, since their registers settle only
at the first edge. Ctrl pulses ``reload`` in the first cycle after reset, in
the cycle after a taken sync, and two cycles after an accepted ``LATE_LIMIT``,
``LEAD`` or ``TICK`` write, because ``floor_time`` follows such a write a cycle
late. The in unit and the store load all last accepted times and floors from
``floor_time`` in the reload cycle and again in the next, so a pulse one cycle
early would still load the new settings. The node bounds follow them down the
tree, one level per cycle. Floors fall after each reset too, because the
bounds reset to 0 and the first ``floor_time`` lies before 0.

Hazards
-------

* Equal-depth tree. Keep all leaves ``TREE_DEPTH`` levels deep. Fallen bounds
  climb one level per cycle after a reload, and in an unbalanced tree at 33
  streams a key from a shallow leaf overtook the fallen bound of a deep
  subtree. With equal depth, keys and bounds travel in step.
* Floors and reload. A floor may follow ``floor_time`` only while its path is
  empty, and ``floor_time`` lags the late limit by ``P_WAIT*TICK`` so that no
  single in a port buffer or the in pipeline lies below it, which the order
  check also relies on. If you change the in unit, keep its worst wait within
  ``P_WAIT``, and keep the reload timing and both forget cycles.
* Closing bound. Because groups close on ``merged.bound``, it must not exceed a
  key that has left the root and is not yet taken, and a new stage after the
  root must feed it. It can stay high for ``TREE_DEPTH + 2`` cycles after a
  reload, which is harmless only because no group is open then.
* Opener FIFO bound. A push into a full opener queue is not refused. The
  ``REFUSED_OPENER`` rule at enable is the only guard, and
  ``thy_coin_delay_chk`` asserts it. Change the rule, the line length and the
  range of ``OPENER_DEPTH`` together.
