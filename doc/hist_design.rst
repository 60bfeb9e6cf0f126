Histogrammer design
===================

``thy_hist_top`` is a pipeline of eight units joined by interfaces. The record
path never stalls between the input port and the update FIFO, and the only
place where a record can wait is the head of that FIFO, in front of the pending
table. Every unit is a module under ``rtl/hist``, its bound checker is under
``rtl/hist/chk`` and the file list is ``rtl/thy_hist.f``.

.. code-block:: text

    s_axis -> in -> geom -> lor -> addr -> FIFO -> rmw <-> axi <-> m_axi
                                                          ^
    apb, frame, irq <-> ctrl <-> clear --------------------+

================== ===================================== =========================
Unit               Contents                              Cycles
================== ===================================== =========================
``thy_hist_in``    decode, kind and module rejects,      1
                   bank tag, credits
``thy_hist_geom``  module table (two copies), points     4
``thy_hist_lor``   fold, 22-stage CORDIC, bins,          29
                   plane table
``thy_hist_addr``  stride products, range check, word    5, then the FIFO
                   and lane, 64-entry update FIFO
``thy_hist_rmw``   pending table, write issue, data RAM  1 for the lookup
``thy_hist_clear`` bank clear bursts                     
``thy_hist_axi``   AR queue, write arbiter, W order,     
                   response routing
``thy_hist_ctrl``  APB, configuration, bank states,      
                   swap, counters
================== ===================================== =========================

A record taken in cycle ``c`` reaches the FIFO input in cycle ``c + 39`` and,
with the FIFO empty, the table's lookup in cycle ``c + 40``.

Input and credits
-----------------

``thy_hist_in`` counts the records between the port and the table: one more
for each accepted record, one less for each reject at the end of
``thy_hist_addr`` and for each update that leaves the FIFO. ``s_axis_tready``
is high while that count is below the FIFO's 64 entries, so the FIFO can never
overflow and the pipelines need no ready signal. The ready, the credit count,
``ENABLE`` and the swap hold are all flops, so ``s_axis_tready`` has no path
from an input. The accept is reported to the control unit in the cycle in
which the record is taken. A swap taken at the end of the same cycle then finds
the record in the old bank's outstanding count, which keeps the old bank from
closing early.

Geometry
--------

``thy_hist_geom`` reads both module table copies in the cycle after a record
arrives, forms the depth from the DOI, then the four products of the local
position and depth with the module's axis and depth vectors, and adds them with
the origin in one rounded sum. The origin's low 14 bits are zero in that sum,
so the single rounding is exact. The table is two ``thy_hist_ram_1r1w``
instances of 64 entries of 125 bits, which map to ``fakeregfile_128x64``
macros. The module enable bits are flops in the control unit.

``thy_hist_lor`` folds the direction in its first cycle and then runs the 22
CORDIC stages (``thy_hist_cordic``), one micro-rotation per stage with the
direction, point 1 and the angle in parallel. Rings and the plane table
(``thy_hist_lor_plane``) work beside the CORDIC. The bin products use
``thy_hist_lor_mult``, a three-stage multiplier of 13-bit slices.

Address and FIFO
----------------

``thy_hist_addr`` multiplies the TOF, plane and angle by both 16-bit halves of
their strides, joins the halves, adds the terms in two levels, compares the
50-bit offset with ``BANK_SIZE`` and adds the bank base. Binned records enter
the FIFO, a ``thy_hist_fifo`` of 64 entries. Rejected records are counted by
cause at the same point and return their credit.

Pending table
-------------

``thy_hist_rmw`` keeps each entry's tag, bank bit, state, lane counts, a
running sum of the counts and the kept and saturated totals of its outstanding
write in flops, and the words read from memory in a ``thy_hist_ram_1r1w`` of
``PENDING`` words of 128 bits. The lookup compares the FIFO head with every
busy entry's registered tag, picks the lowest free entry with a prefix OR of
logarithmic depth, and updates the table at the end of the cycle, so the next
update sees the allocation without a bypass. A miss pushes its read in the
next cycle. The write issue picks the first write-queued entry at or after a
round-robin pointer with the same prefix OR, takes its counts and reads the
data RAM in its first stage, and adds, saturates, writes back and pushes the
write in its second. The second stage's flag is a flop and drives
``m_axi_rready`` low in the write-back cycle, so the ready has no path from an
input. The running sum of the counts gives the lost amount of an error without
an add across the lanes.

Memory port
-----------

``thy_hist_axi`` queues table reads in a FIFO of ``PENDING + 1`` entries and
table writes in a queue of 16, and drives AW, W and AR from registers. The
write arbiter grants the table first and counts the table writes that pass a
waiting clear, so the clear gets its burst after eight of them. A one-bit FIFO
of 8 entries records whether each AW grant was a table write or a clear burst,
and the W register follows it beat by beat. A flag per table ID and direction,
and a count of clear bursts, tell a response with nothing outstanding, which is
taken, dropped and reported. ``m_axi_rready`` is the table's registered ready,
so no input reaches an output.

``thy_hist_clear`` issues the bursts of one bank in address order with up to
eight outstanding and reports the clear done when the last response has
returned.

Control
-------

``thy_hist_ctrl`` contains ``thy_hist_ctrl_regs`` (APB, configuration and
refusal rules, interrupts), ``thy_hist_ctrl_bank`` (bank states, swap and the
clear queue) and ``thy_hist_ctrl_count`` (outstanding counts, counters and the
snapshot). The APB address is decoded and the read word registered in the setup
cycle, so ``prdata`` comes from a flop. The bank states are
``bank_state_q``, which the testbench monitor reads to dump each bank's image
at its close.

The written, saturated and lost events of the table are decoded from the AXI
responses (``m_axi_bid`` and ``m_axi_rid``) late in the cycle. Their steps are
therefore registered per bank, the lost read and lost write steps apart, and
each bank's outstanding count and its ``WRITTEN``, ``SATURATED`` and ``LOST``
frame counters are read as the register plus the registered steps. A count
reads the same in every cycle as if its step had been added at once, so the
snapshot, ``STATUS.IDLE`` and the bank closes are unchanged. A step registered
in the cycle its bank is activated is dropped with the rest of the old frame.
