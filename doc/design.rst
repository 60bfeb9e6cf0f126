Thyone-PET microarchitecture
============================

The block is a chain of eight units joined by SystemVerilog interfaces. Every
unit after the queue is a fixed-delay pipeline, so an event's record time
follows from its launch cycle alone. This document gives each unit's job and
the exact cycle contract of each interface, which the bound checkers and the
unit tests hold the RTL to.

Units
-----

==================== ========================================================
Unit                 Job
==================== ========================================================
``thy_ingest``       framing, calibration, slot claim and drop, queue of
                     calibrated charges, head of the queue to norm
``thy_norm``         energy sum and verdict as the frame arrives
                     (``thy_norm_energy``), reciprocal, u8 query, row and
                     column sums, Anger centroid cell
``thy_coarse``       correction table, window clamp, prepared slot, launch,
                     address schedule of both passes
``thy_ref``          library banks, AXI4 load port, table bus
``thy_dist``         staging and active query, 64-lane squared distance,
                     adder tree
``thy_knn``          k-smallest selector, pass decision, mean position
``thy_time``         skew, four earliest stamps, result queue, offset
``thy_ctrl``         APB registers, counters, credits, descriptor FIFO,
                     packer, output FIFO, load gate
==================== ========================================================

The energy verdict is made while the frame arrives, from the calibrated beat
stream, so a rejected event never enters the queue order and never delays the
event behind it. This keeps the port formula free of reject terms at every
parameter set.

Interface contracts
-------------------

Cycle numbers are relative to the cycle named in the first column. "Valid in
cycle n" means the signal is high in cycle n only, unless stated otherwise.

==================== ============================================================
Interface            Contract
==================== ============================================================
``thy_beat_if``      A beat taken on ``s_axis`` in cycle ``t`` appears calibrated
                     in ``t + 3`` (``LAT_CAL``). Only beats of frames that hold a
                     slot appear. ``first`` marks beat 0 and carries the frame's
                     configuration; ``last`` marks the final beat of a complete
                     frame only, so a faulty frame never shows ``last``.
``thy_verdict_if``   For a ``last`` beat in cycle ``c`` the verdict is valid in
                     ``c + 2`` (``t_last + 5``), with the slot and the energy sum.
``thy_head_if``      ``valid`` stays high with stable data until ``take``. A take
                     in cycle ``h`` pops the head, and the next head is valid no
                     earlier than ``h + 2``. A verdict accepted in cycle ``v`` on
                     an empty queue gives ``valid`` from ``v + 2``.
``thy_query_if``     ``valid`` pulses in ``h + LAT_NORM`` (``7 + NORM_STEPS``, 11
                     at the default build) and writes the staging register. The
                     query and mask stay stable until the next take. ``load``
                     pulses in the cycle the first-of-event pattern reaches
                     dist. Norm takes no new event before the cycle after
                     ``load``.
``thy_prep_if``      ``valid`` pulses in ``h + LAT_NORM`` together with the query
                     ``valid`` and carries the centroid cell.
``thy_launch_if``    ``valid`` pulses in the launch cycle ``a``, the cycle of the
                     first address. Coarse launches in ``a`` only if
                     ``credit_avail`` was high in ``a - 1``. On an idle engine
                     ``a = k + 3`` for a prep pulse in cycle ``k``.
``thy_addr_if``      One address per cycle, ``PASS_LEN`` cycles from ``a`` with no
                     gap, then the re-centered pass from ``x1 + 1``.
``thy_pat_if``       The pattern for an address valid in ``n`` is valid in
                     ``n + 4`` (``LAT_REF``) with the same tag.
``thy_cand_if``      The distance for a pattern valid in ``n`` is valid in
                     ``n + 1 + TREE`` (``LAT_DIST``) with the same tag. The
                     first-of-event pattern is compared with the staged query.
``thy_decision_if``  For a last-of-pass candidate in cycle ``n`` the decision
                     is valid in ``n + 2`` (``LAT_DECIDE``). A re-centered pass
                     always ends final. The origin is the clamped window origin
                     around the nearest point, and it is used only with
                     ``recenter``.
``thy_result_if``    For a final decision in cycle ``x`` the result is valid in
                     ``x + 2`` (``LAT_RESULT``). ``kcode`` is the event's code as
                     received, and ``entry_valid`` marks all 16 kept entries.
``thy_time_if``      Valid in ``x + 2``, the same cycle as the result.
``thy_table_if``     A request in cycle ``c`` has its read data in ``c + 2``
                     (``TBL_READ_LAT``).
==================== ============================================================

Ctrl writes the record into the output FIFO in ``x + 2``, so it can leave on
``m_axis`` from ``x + 3``. The engine takes the next launch in ``x + 1``.

Tables and RAMs
---------------

Every array sits behind ``thy_ram_sp`` or ``thy_ram_1r1w``. An array over
4,096 bits maps to ASAP7 macro tiles (``fakeram7_256x256`` for 256-bit words,
``fakeram7_2048x39`` for narrow words, ``fakeregfile_128x64`` for 1R1W) with a
tile mux on the read side. The simulation models of these macros are in
``dv/macros``. The library banks register every tile output before the tile
mux (``OUT_REG``), because the 32 macros sit far apart.

============== ================ ============ ===========
Array          Size (default)   Wrapper      Owner
============== ================ ============ ===========
Library        2 x 4,096 x 256  single-port  ref
Queue          16 x 64 x 12     1R1W, one    ingest
                                array, a
                                beat per
                                column group
                                (bit write
                                mask)
Correction     4,096 x 12       single-port  coarse
Time offset    4,096 x 16       single-port  time
Channel        64 x 45          flops        ingest, time
============== ================ ============ ===========

Reset
-----

Every unit resets its control state from ``rst_n`` in the same cycle, except
``thy_ref``. Its registers reset from a copy of ``rst_n`` registered once, and
``rst_n`` itself reaches only that flop and the gating of the five load-port
handshakes (``s_axi_awready``, ``s_axi_arready``, ``s_axi_wready``,
``s_axi_bvalid`` and ``s_axi_rvalid``). The clock reaches the unit's flops long
after the edge at the block's pins, so every flop behind a block input needs
added hold delay, and the registered copy keeps that delay off the path from
``rst_n`` to the handshakes. The unit's state resets one cycle after that of
the other units, so while the copy is low the handshakes, the pattern
``valid``, the load-gate request and every table and library access are held
low. No port or link shows the difference.
