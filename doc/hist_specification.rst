Histogrammer specification
==========================

The histogrammer ``thy_hist_top`` takes the coincidence records of the
coincidence processor, one 256-bit AXI4-Stream beat per record, and adds one
count to the bin of a 3-D time-of-flight sinogram that the record's line of
response (LOR) falls in. The sinogram is held in external memory, which the
block reads and writes through an AXI4 master. Two banks in that memory take
turns: one counts the current frame while the other holds the last frame for
the host and is then cleared. A swap between them loses and double-counts no
record. It is usable without the other Thyone-PET blocks. This document gives
every rule that you need to predict each bank's memory image and every counter
from what the ports took and when. The ports, the registers, the memory layout
and the record fields are in the histogrammer interface document.

Build parameters
----------------

The block is built for one parameter set, given as the Verilog macros
``THY_HIST_PENDING``, ``THY_HIST_BIN_W`` and ``THY_HIST_RINGS_MAX``.

================ ======= ========================== ===============================
Parameter        Default Range                      Meaning
================ ======= ========================== ===============================
``PENDING``      64      4 to 64                    entries of the pending table
``BIN_W``        16      16 or 32                   bits of one sinogram bin
``RINGS_MAX``    128     16 to 128                  rings the plane table can serve
================ ======= ========================== ===============================

================== =============================== =========
Name               Rule                            Default
================== =============================== =========
``LANES``          ``128 / BIN_W``                 8
``BIN_MAX``        ``2**BIN_W - 1``                65,535
``LANE_COUNT_MAX`` 255                             255
``UPDATE_DEPTH``   64                              64
``PLANE_ENTRIES``  ``2*RINGS_MAX - 1``             255
================== =============================== =========

Records
-------

A record is taken in every cycle in which ``s_axis_tvalid`` and
``s_axis_tready`` are both high. What happens to it depends on ``ENABLE`` in
that cycle:

* While ``ENABLE`` is 0 the record is discarded and counted in
  ``CNT_DISCARDED``. It belongs to no bank.
* While ``ENABLE`` is 1 the record is accepted into the active bank. It counts
  in that bank's ``RECORDS`` and sets the bank's ``TIME_LAST`` to the record's
  ``TIME``, and ``TIME_FIRST`` too when it is the bank's first record since the
  bank became active. The record then either bins one count in the bank or is
  rejected with exactly one cause.

``s_axis_tready`` is low in reset, in the first cycle after reset, while a swap
is pending (see below), and while the pipelines hold as many records as the
update FIFO has free slots. It is high in every other cycle, and while
``ENABLE`` is 0 it does not wait for credits.

A record taken in cycle ``c`` reaches the input of the update FIFO in cycle
``c + 39``, where a rejected record is counted, and with the FIFO empty it
meets the table's lookup in cycle ``c + 40``. A miss queues its read in the
next cycle, so with an idle read channel its AR is offered a few cycles later.
The pipelines never stall, so these cycles hold for every record.

Rejects
~~~~~~~

The checks are made in this order, and the first that fails decides the cause.
Every cause has its own counter per bank.

========== ==================================================================
Cause      The record is rejected when
========== ==================================================================
``KIND``   its ``KIND`` is prompt and ``CTRL.PROMPT`` is 0, or delayed and
           ``CTRL.DELAYED`` is 0
``MODULE`` ``MODULE_A`` equals ``MODULE_B``, or either module's enable bit is 0
``POINT``  the two transaxial points are equal (``dx = dy = 0`` below)
``RING``   either end's ring lies outside ``[0, RINGS)``
``PLANE``  the plane table entry of the ring difference is not valid, or the
           plane is negative
``RADIAL`` the radial bin lies outside ``[0, RADIAL)``
``TOF``    the TOF bin lies outside ``[0, TOF_BINS)``
``RANGE``  the byte offset of the bin is ``BANK_SIZE`` or more
========== ==================================================================

Geometry
--------

Every quantity below is an integer. ``>>`` is an arithmetic shift to the right,
which rounds towards minus infinity, and every product is exact. Lengths are in
units of 1/1024 mm unless stated.

Points
~~~~~~

For each side of the record, with module ``m``, ``POS_X`` and ``POS_Y`` (Q8.8
mm, unsigned) and ``DOI`` (Q2.4 bins, unsigned), and module table entry ``m``:

.. code-block:: text

    x     = POS_X * 4
    y     = POS_Y * 4
    depth = DOI_SCALE * DOI + DOI_OFFSET
    px    = ORIGIN_X + ((x * AXIS_X + depth * DEPTH_X + 2**13) >> 14)
    py    = ORIGIN_Y + ((x * AXIS_Y + depth * DEPTH_Y + 2**13) >> 14)
    pz    = AXIAL + y        when Y_NEGATE is 0
    pz    = AXIAL - y        when Y_NEGATE is 1

``AXIS_X``, ``AXIS_Y``, ``DEPTH_X`` and ``DEPTH_Y`` are signed Q1.14.
``ORIGIN_X``, ``ORIGIN_Y`` and ``AXIAL`` are signed 20-bit values,
``DOI_SCALE`` a signed 12-bit value and ``DOI_OFFSET`` a signed 18-bit value.
Every point fits 22 signed bits for every register value, so nothing wraps.

Fold
~~~~

Point 1 is side A and point 2 is side B, with ``dx = px2 - px1``,
``dy = py2 - py1`` and ``dt = DT``. When ``dy < 0``, or ``dy = 0`` and
``dx < 0``, the record is folded: the two points (with their ``pz``) are
exchanged, so ``dx`` and ``dy`` change sign, and ``dt`` becomes ``-DT`` (21
bits, so ``-2**19`` does not wrap). After the fold ``(dx, dy)`` lies in the
half-plane of angles ``[0, pi)``, and the rest of this section uses the folded
ends.

CORDIC
~~~~~~

A CORDIC in vectoring mode finds the angle and length of the folded direction,
and the same micro-rotations turn point 1 into the LOR's own frame. Every value
is a signed 32-bit integer in units of 2**-16 mm (the 1/1024 mm value times 64)
and ``z`` is a signed 28-bit angle in units of ``pi * 2**-27``, kept modulo
``2**28``. Near pi an intermediate ``z`` passes ``2**27`` and wraps, but the
final one always lies in ``[-2**27, 2**27)``, so unbounded arithmetic gives the
same result. The direction
is first turned a quarter turn clockwise into the right half-plane:

.. code-block:: text

    x0 = dy * 64      y0 = -dx * 64      z0 = 2**26
    u0 = py1 * 64     v0 = -px1 * 64

For ``i = 0 .. 21``, with ``A[i] = round(atan(2**-i) * 2**27 / pi)``:

.. code-block:: text

    if y_i >= 0:
        x_{i+1} = x_i + (y_i >> i)     y_{i+1} = y_i - (x_i >> i)     z_{i+1} = z_i + A[i]
        u_{i+1} = u_i + (v_i >> i)     v_{i+1} = v_i - (u_i >> i)
    else:
        x_{i+1} = x_i - (y_i >> i)     y_{i+1} = y_i + (x_i >> i)     z_{i+1} = z_i - A[i]
        u_{i+1} = u_i - (v_i >> i)     v_{i+1} = v_i + (u_i >> i)

The results are ``phi = z22``, the LOR length ``len = x22``, point 1's position
along the LOR ``t1 = u22`` and the radial offset ``s = v22``. ``len``, ``t1``
and ``s`` carry the CORDIC gain ``K = 1.6467602...``, which the scale
registers absorb. ``phi`` approximates ``atan2(dy, dx)``, ``t1`` approximates
``K * (px1*cos(phi) + py1*sin(phi))`` and ``s`` approximates
``K * (py1*cos(phi) - px1*sin(phi))``, all in the units above. No value
overflows 32 bits.

Bins
~~~~

.. code-block:: text

    angle  = clamp((phi * ANGLES) >> 27, 0, ANGLES - 1)
    radial = ((s * RADIAL_SCALE) >> 40) + RADIAL_CENTER
    ring_j = ((pz_j - Z_MIN) * RING_SCALE) >> 30            for ends j = 1, 2
    plane  = PLANE_OFFSET[ring_2 - ring_1 + RINGS_MAX - 1] + ring_1 + ring_2
    mid    = t1 + (len >> 1)
    shift  = (dt * TOF_DT_SCALE) >> 4
    tof    = (((mid - shift) * TOF_SCALE) >> 40) + TOF_CENTER

``RADIAL_SCALE``, ``RING_SCALE``, ``TOF_SCALE`` and ``TOF_DT_SCALE`` are
unsigned 24-bit values, ``RADIAL_CENTER`` and ``TOF_CENTER`` signed 16-bit
values and ``Z_MIN`` a signed 22-bit value. ``mid - shift`` needs 42 bits,
because ``shift`` reaches ``2**39``. The angle clamp covers the CORDIC's
residual error near 0 and pi, since the fold is exact. The ring and plane are
computed only when both rings lie in ``[0, RINGS)``. A positive ``dt`` means
that the photon at end 1 came first, so the annihilation point lies towards end
1 of the midpoint. The interface document shows how software derives every
scale from a scanner's dimensions.

Address
~~~~~~~

A binned record updates one ``BIN_W``-bit lane of one 128-bit memory word:

.. code-block:: text

    offset = KIND * KIND_STRIDE + tof * TOF_STRIDE + plane * PLANE_STRIDE
             + angle * ANGLE_STRIDE + radial * BIN_BYTES
    addr   = BANK_BASE[bank] + offset      (40 bits)
    word   = addr >> 4
    lane   = (addr >> log2(BIN_BYTES)) mod LANES

``offset`` is exact (50 bits) and is compared with ``BANK_SIZE`` before the
base is added. Lane 0 is bits ``BIN_W-1:0`` of the word.

Pending table
-------------

Keeping each memory word's reads and writes apart is the table's job. AXI
gives no order between reads and writes or between IDs, so a word must never
have a read and a write, or two writes, outstanding at once. The table has
``PENDING`` entries. Each holds a word tag, a bank bit, a state, one count per
lane (0 to ``LANE_COUNT_MAX``) and the total of increments in its outstanding
write. The AXI ID of an entry's transactions is its entry number, and the clear
engine uses ID 127.

An update at the head of the update FIFO is compared in one cycle with the tags
of every entry that is not free, as they were at the start of the cycle. Every
event writes the table at the end of its cycle, so an update sees the
allocation that the previous update made.

================================= =============================================
Event                             Action
================================= =============================================
update hits an entry              add one to the lane's count
update misses                     allocate the lowest free entry in state
                                  reading, its lane's count at one, and queue a
                                  read of its word
miss with no free entry, miss     the update waits at the FIFO head
while the AXI master has no room
for its read, or hit on a lane
whose count is ``LANE_COUNT_MAX``
R returns OKAY                    keep the word in the data RAM, state write
                                  queued
write issue, first stage          take and clear the counts, read the data RAM,
                                  state writing
write issue, second stage         add the taken counts to the kept word,
                                  saturating each lane at ``BIN_MAX``; write
                                  the sum back to the data RAM and send it on W;
                                  keep the totals of increments that fitted and
                                  that saturated
B returns OKAY                    count the write's totals as written and
                                  saturated; state write queued if any count is
                                  non-zero, else free
R or B returns an error           count the entry's counts and the failed
                                  write's totals as lost, free the entry and set
                                  the bank's error flag
================================= =============================================

A bank's error flag clears when a ``CLEAR`` of that bank is taken.

The increments that do not fit under ``BIN_MAX`` in the second stage are
counted as saturated only when the write's B response returns, together with
the written ones. A write whose increments all saturated still holds its entry
and its bank's outstanding count until then, so a bank never closes, and is
never cleared, while a write to it is outstanding. The write issue takes the first write
queued entry at or after a round-robin pointer, which then moves past it. It
waits while the AXI master has no room for the write.

The AXI master's read queue holds a read of every entry, so within the block a
miss never waits for room to queue its read.

An update can meet another event on the same entry in the same cycle. Its
increment then goes to the count that follows the event:

==================================== ========================================
Meeting in one cycle                 Outcome
==================================== ========================================
hit and first stage of a write issue the increment stays in the count for the
                                     next write
hit and second stage                 the increment stays in the count for the
                                     next write
hit and R OKAY                       the increment is added, state write
                                     queued
hit and B OKAY with no counts        the entry stays busy in state write
                                     queued with the increment
hit and R or B error                 the increment is lost with the rest
==================================== ========================================

The data RAM has one write port, used by R returns and by the second stage, so
``m_axi_rready`` is low in every cycle in which a second stage writes back.
``m_axi_bready`` is high in every cycle out of reset. Entries leave the reading
and writing states only by their own responses, so the outstanding reads and
writes can never exceed ``PENDING``.

Clear engine
------------

The clear engine writes zeros over one bank at a time in 16-beat INCR bursts of
16-byte beats (256 bytes), from ``BANK_BASE`` upwards, with up to eight bursts
outstanding. A bank is clean when every burst has had its B response and every
response was OKAY. A clear that meets an error sets the bank's error flag and
the bus-error interrupt when it ends and the bank goes to dirty. It ends when
every response of the clear has returned. The clear issues every burst of the
bank even after an error. When both banks are clearing, bank 0 is cleared
first.

AXI4 does not interleave the W beats of two writes, so the write channel is
shared by whole transactions, and W beats follow the order of their AW. A
queued table write always goes first, and the clear takes the channel whenever
no table write is queued. While the clear waits it is granted one burst after
every eight table writes. The clear therefore writes at least one burst per 24
write-channel cycles under a full table load, and with no table load one burst
per ``max(16, (Lw + 16) / 8)`` cycles, where ``Lw`` is the memory's write
latency from the last W beat to its B response.

Banks
-----

Each bank is in one of six states.

=============== =============== ================================================
From            To              When
=============== =============== ================================================
dirty, closed   clearing        software writes the bank's ``CLEAR`` bit and the
                                write is taken
clearing        clean           the clear has finished with every response OKAY
clearing        dirty           the clear has finished with an error
clean           active          ``ENABLE`` is set with ``CTRL.BANK`` naming the
                                bank, or a swap is taken while ``ENABLE`` is 1
active          draining        a swap is taken, or ``ENABLE`` is cleared
draining        closed          the bank's outstanding count is zero
dirty, clearing software writes the bank's base or ``BANK_SIZE``
clean, closed
=============== =============== ================================================

A bank's outstanding count rises by one when a record is accepted into it. It
falls by one when the record is rejected, and by the number of its increments
when they are written, saturated or lost. A closed bank therefore holds every
count of its frame, and nothing of the block writes to it again until it is
cleared. A bank's frame counters are cleared when the bank becomes active.

A write of ``BANK0_BASE_LO`` or ``BANK0_BASE_HI`` makes bank 0 dirty, a write of
a bank 1 base makes bank 1 dirty, and a write of ``BANK_SIZE_LO`` or
``BANK_SIZE_HI`` makes both dirty. These registers can be written only while
the block is disabled and idle, so neither bank is then active, draining or
clearing.

Swap
~~~~

A swap is requested by a write of 1 to ``CTRL.SWAP`` while ``ENABLE`` is 1 and
stays 1, or by ``frame`` high for a cycle while ``ENABLE`` is 1. A request while
``ENABLE`` is 0 is ignored and counted in ``CNT_SWAP_IGNORED``. A request in
cycle ``c`` is handled at the end of that cycle:

* When the standby bank is clean, the swap is taken at once. Every record
  accepted in cycle ``c`` or before counts in the old bank and every record from
  cycle ``c+1`` in the new one, so ``s_axis_tready`` is not lowered.
* Otherwise the swap is pending, ``s_axis_tready`` is low from cycle ``c+1``,
  and ``CNT_HELD_CYCLES`` counts every cycle in which a swap is pending. The
  swap is taken at the end of the first cycle in which the standby bank is
  clean, and the next record goes to the new bank.

A request while a swap is pending is counted in ``CNT_OVERRUNS``, raises the
overrun interrupt and merges with the pending swap. A request in the cycle at
whose end a pending swap is taken is an overrun and merges with it. A frame
pulse and a ``CTRL.SWAP`` write in the same cycle are one request. Clearing
``ENABLE`` cancels a pending swap, counted in ``CNT_SWAP_CANCELLED``, and sends
the active bank to draining. Every swap taken counts in ``CNT_SWAPS``.

Drain bound
~~~~~~~~~~~

A bank that enters draining in cycle ``c`` is closed by cycle
``c + DRAIN_BOUND`` when the memory answers every read within ``Lr`` cycles and
every write within ``Lw`` cycles of its request, with

.. code-block:: text

    DRAIN_BOUND = 64 + (UPDATE_DEPTH + 64) * (Lr + Lw + 2 * PENDING + 64)

The bound counts every update that can be queued ahead of the last record of
the bank, each waiting at most for one entry's read and write round trip, the
write issue's round-robin and one clear burst.

Configuration
-------------

The geometry, scale, stride, bank and size registers, the module and plane
tables, the module enable bits and ``CTRL.BANK``, ``CTRL.PROMPT`` and
``CTRL.DELAYED`` can be written only while ``ENABLE`` is 0 and the block is
idle. The block is idle when no record is in the pipelines, the update FIFO or
the table, no bank is draining and no clear runs. A write at another time is
refused with ``pslverr`` and changes nothing.

Setting ``ENABLE`` checks the rules that join registers. When one fails the
write is refused with ``pslverr``, ``ENABLE`` stays 0 and a status bit names
every failed rule:

============ ================================================================
Status bit   Rule
============ ================================================================
``ALIGN``    both bases and ``BANK_SIZE`` are non-zero multiples of 4,096
``OVERLAP``  the two banks ``[BANK_BASE, BANK_BASE + BANK_SIZE)`` do not
             overlap and neither passes ``2**40``
``STRIDE``   every stride is a multiple of ``BIN_BYTES``
``BANK``     the bank named by ``CTRL.BANK`` is clean
============ ================================================================

A write of ``CLEAR`` is refused with ``pslverr`` unless every bank it names is
dirty or closed and the ``ALIGN`` and ``OVERLAP`` rules hold, so a clear never
crosses a 4 KB boundary or erases the other bank. A refused ``CLEAR`` starts
nothing. The status bits of a refused ``ENABLE`` hold until the next write of
``CTRL``.

Reset and errors
----------------

There is one clock and one synchronous reset, ``rst_n``, active low. AXI has
one reset for both ends of a link, so ``rst_n`` must reset the memory slave and
the interconnect of the ``m_axi`` link together with the block. Otherwise a
write burst cut by the reset would take the beats of the next burst. While
``rst_n`` is low and in the first cycle after it rises, no port accepts a
transfer: ``s_axis_tready``, ``m_axi_rready``, ``m_axi_bready`` and ``pready``
are low and every valid is low. Reset frees the table, empties the pipelines
and the FIFO, clears every counter, register, module enable bit and plane
table valid bit (``ANGLES`` alone resets to 1), and leaves both banks dirty. RAM contents are not reset and
are never read before they are written.

A response whose ID has no transaction outstanding breaks the rule above. It
is taken and dropped, counted in ``CNT_PROTOCOL_ERRORS``, and sets
``STATUS.PROTOCOL`` and its interrupt. No promise is made about the banks after
one.

Counters
--------

Counters are 32 bits and wrap. ``SNAPSHOT`` copies every counter and every
bank's outstanding count in one cycle, and counter reads return the copy.

Two identities hold in every cycle, for each bank:

.. code-block:: text

    RECORDS = PROMPT + DELAYED + sum of REJECT[cause] + records in the pipelines and the FIFO
    PROMPT + DELAYED = WRITTEN + SATURATED + LOST + counts and write totals in the table

A record is binned, and counts in ``PROMPT`` or ``DELAYED`` by its kind, when
its update leaves the FIFO into the table.

Protocol models
---------------

The table's protocol is checked in Murphi at the smallest size at which
requests collide: two entries, two banks of two words of two lanes, a bin
maximum of two and a lane count maximum of two. ``make model`` runs both
models (``formal/murphi``), which check that no word has two transactions
outstanding, that memory plus the table's counts and unanswered writes equals
the increments accepted less the lost and saturated ones, that a bank holds
nothing once it is neither active nor draining, and that nothing deadlocks. The
message model holds updates, AR, R, AW with its W beats and B as messages
answered in any order across IDs, with the clear engine, the bank states and
the swap. The pipeline model steps the table cycle by cycle with the meetings
of the table above.

The models found three faults in the rules as first written, and the rules
above carry their fixes:

* A write whose increments all saturated had a total of zero, so its bank's
  outstanding count reached zero while the write was in flight. The bank could
  close and be cleared, and the stale word then landed in the cleared bank.
  Saturated increments are therefore counted at the B response.
* A clear that sent its bank to dirty at its first error response left later
  responses of the clear ID outstanding, and a new clear would count them.
  The bank goes to dirty only after every response of the clear.
* A base write taken while a clear ran made the bank dirty, a second clear was
  taken, and the first clear's last response then marked the bank clean over
  words that were never written. A running clear keeps the block from being
  idle, so the write is refused.

The model runs are cut to finish in five minutes each. Each model runs once
with swaps and two records per frame, and once without swaps and with up to
five (pipeline) or three (message) records per frame, so saturation and full
lane counts are not combined with swaps. Neither model has reset, backpressure
on the read channel, the write arbiter's share rule (either writer may go
first), the counters or interrupts. The pipeline model has no clear engine and
no bank error flags and takes every write at once, and the message model has
no cycle timing. The update FIFO has one slot.
