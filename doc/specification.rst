Thyone-PET specification
========================

Thyone-PET turns each scintillation event from a SiPM array into one single
with a 3-D position, an energy and a corrected time. Events arrive on an
AXI4-Stream input, are checked and calibrated beat by beat, and wait in a
16-event queue. The engine normalizes the light distribution of the event at
the head of the queue, picks a search window around its Anger centroid,
streams every library pattern in the window through a 64-lane distance
pipeline at one pattern per cycle, and keeps the k nearest patterns. A record
leaves a fixed number of cycles after the event reached the head of the
queue. This document gives every arithmetic rule and every cycle count that
you need to predict the block's output bit for bit. The ports, the record,
the registers and the load port are given in the interface document.

Build parameters
----------------

The block is built for one parameter set, given as the Verilog macros
``THY_CH_SIDE``, ``THY_GRID``, ``THY_WIN`` and ``THY_DOI_BINS``.

=============== ======= ============ ==========================================
Parameter       Default Range        Meaning
=============== ======= ============ ==========================================
``CH_SIDE``     8       6 to 12      SiPM array side
``GRID``        32      16 to 48     library grid side, 1.6 mm pitch
``WIN``         7       5, 7, 9      search window side
``DOI_BINS``    4       1 to 4       depth-of-interaction bins
=============== ======= ============ ==========================================

The derived sizes are listed below. ``clog2`` rounds up, and every field is
at least one bit wide, so ``DOI_BINS = 1`` gives a one-bit DOI field.

============== =================================== =========
Name           Rule                                 Default
============== =================================== =========
``N_CH``       ``CH_SIDE**2``                       64
``BEATS``      ``ceil(N_CH/4)``                     16
``ESUM_W``     ``12 + clog2(N_CH)``                 18
``PAT_W``      ``8*N_CH``                           512
``LIB_BANKS``  ``ceil(PAT_W/256)``                  2
``LIB_DEPTH``  ``GRID**2 * DOI_BINS``               4,096
``IDX_W``      ``clog2(LIB_DEPTH)``                 12
``PASS_LEN``   ``WIN**2 * DOI_BINS``                196
``DIST_W``     ``17 + clog2(N_CH)``                 23
``TREE``       ``ceil(clog2(N_CH)/2)``              3
``NORM_STEPS`` ``ceil(N_CH/16)``                    4
============== =================================== =========

Channel ``c = row*CH_SIDE + col``. Pattern index
``p = (gy*GRID + gx)*DOI_BINS + doi``, where ``gx`` and ``gy`` are the grid
column and row and ``doi`` the depth bin (bin 0 lies at the sensor face).

Frames and the queue
--------------------

Framing
~~~~~~~

A beat is taken in every cycle in which ``s_axis_tvalid`` and
``s_axis_tready`` are both high. The channel number of a beat is
``s_axis_tuser[11:4]``. Beat ``b`` of a frame must carry channel number
``4*b``, and the frame must end with ``tlast`` on beat ``BEATS-1``.

Ingest keeps one frame state: idle, open (collecting, with a queue slot),
dropped (consuming a frame that got no slot) or discarding (consuming the
rest of a faulty frame). Each beat is handled by the first matching row of
this table.

=========================== =========================== ======================================
State and beat              Action                      Counted
=========================== =========================== ======================================
any state, channel 0        a new frame starts (below)  truncation, if the state was open
idle, channel not 0         state discarding            accepted and order error
open, wrong channel number  state discarding            order error
open, ``tlast`` before      state idle                  truncation
the last beat
open, last beat without     state discarding            length error
``tlast``
open, last beat with        frame complete, state idle
``tlast``
dropped or discarding       state idle if ``tlast``
=========================== =========================== ======================================

A discarding or dropped state ends at a beat with ``tlast`` or at the next
beat with channel number 0, so a missing ``tlast`` never swallows the next
frame. A beat that sets the state to discarding and carries ``tlast`` leaves
the state idle. A beat with a nonzero channel number that finds no frame open
is always an order error, whatever the enable, load and queue state. This
covers the rest of a frame that a reset cut off.

A new frame (a beat with channel number 0) is counted as accepted and then
gets the first outcome that applies:

#. The active ``ENABLE`` is 0: the frame is dropped (disabled).
#. The load gate is set: the frame is dropped (load mode).
#. No slot is free: the frame is dropped (queue full).
#. Otherwise the frame opens in a free slot.

A dropped frame is consumed up to its ``tlast`` or the next channel-0 beat
and gets no further count. The channel-0 beat itself is then handled as beat
0 of the frame, so a channel-0 beat with ``tlast`` that opens a frame is a
truncation when ``BEATS > 1``.

When the load gate rises while a frame is open, that frame is aborted in the
cycle the gate is first seen: its slot is released, it is counted once as
dropped (load mode), and the state becomes dropped. This keeps a readout
that stopped in mid-frame from holding a slot and blocking the load.

Slots
~~~~~

The queue has 16 slots. A frame claims a slot at its channel-0 beat and
holds it until its event launches into the search, until it is rejected on
energy, or until it fails (truncation, order or length error, load abort).
A slot released in cycle ``t`` is free for a first beat from cycle ``t+1``.
A first beat in cycle ``t`` sees the slots free at the start of cycle ``t``,
plus the slot of a frame that the same beat truncates, which the new frame
reuses. The release cycles are:

* frame error: the cycle of the beat that shows the error;
* load abort: the first cycle with the load gate set (see the interface
  document for when a write of ``LOAD_REQ`` is seen);
* energy reject: ``t_last + 5``, where ``t_last`` is the cycle of the frame's
  last beat;
* launch: the launch cycle ``a`` of the event.

Configuration capture
~~~~~~~~~~~~~~~~~~~~~

A frame takes the active configuration (k code, energy window low and high)
in the cycle of its channel-0 beat, and the event uses it from calibration to
record. The active configuration is the shadow configuration copied by
``CTRL.APPLY`` (see the interface document for the cycle).

Calibration
~~~~~~~~~~~

Every channel ``c`` has a pedestal ``ped`` (12 bits), an unsigned Q1.15 gain
``gain`` (16 bits), a mask bit and a signed 16-bit time skew. With the raw
charge ``q`` (12 bits) the calibrated charge ``cal`` and the saturation flag
``sat`` are::

    d    = max(q - ped, 0)
    v    = (d * gain + 2**14) >> 15
    cal  = 0                    if masked
           min(v, 4095)         otherwise
    sat  = not masked and (q == 4095 or v > 4095)

The saturated count of an event is the number of channels with ``sat`` set.
The hit flag of a channel is its ``tuser`` hit bit, and a masked channel never
counts as hit. Lanes past ``N_CH`` in the last beat are ignored.

Energy verdict
~~~~~~~~~~~~~~

The energy sum ``E`` is the sum of ``cal`` over all channels (``ESUM_W``
bits). The event is rejected when ``E == 0``, ``E < E_LOW`` or
``E > E_HIGH``, with the window of the event's own configuration. A rejected
event is counted as energy rejected in cycle ``t_last + 5``, releases its slot
in that cycle and gets no record. An event with every channel masked has
``E = 0`` and is rejected. An event with every channel saturated is handled
normally.

Normalization and centroid
--------------------------

The accepted event's calibrated charges are normalized to unsigned 8-bit
values at 1/512 of the energy sum per LSB, using a reciprocal formed from a
seed table and one Newton-Raphson step.

Reciprocal
~~~~~~~~~~

Let ``W = ESUM_W`` and ``s`` the number of leading zeros of ``E`` as a W-bit
value (``E`` is never 0 here). With ``M = E << s`` (W bits, top bit set)::

    x   = M >> (W - 16)                            16 bits, 2**15 <= x < 2**16
    i   = (x >> 8) & 127                           seed index
    Y0  = SEED[i]
    T   = (x * Y0) >> 14
    F   = 2**19 - T
    Y1  = min((Y0 * F) >> 18, 2**17 - 1)

``SEED[i] = round(2**17 / (1 + (2*i + 1)/256))`` for ``i`` in 0 to 127,
rounding half up. ``Y1`` approximates ``2**17 * 2**15 / x``. The table is a
generated constant (``rtl/thy_norm_seed_rom.sv``, written by
``rtl/gen/gen_seed_rom.py``).

Normalized channels
~~~~~~~~~~~~~~~~~~~

For every channel::

    qn  = (cal << s) >> (W - 12)                   12 bits
    n   = min(255, (qn * Y1 + 2**18) >> 19)

``n`` is about ``512 * cal / E``. Masked channels have ``cal = 0`` and so
``n = 0``, and they take no part in the distance.

Centroid
~~~~~~~~

Row and column sums of the calibrated charges give the Anger centroid::

    colsum[j] = sum over rows r of cal[r*CH_SIDE + j]
    rowsum[r] = sum over columns j of cal[r*CH_SIDE + j]
    AX  = sum over j of (2*j + 1) * colsum[j]
    AY  = sum over r of (2*r + 1) * rowsum[r]
    qx  = (AX << s) >> (W - 12)
    UX  = (qx * Y1) >> 17
    cell_x = min(63, (UX * KU) >> 22)

and the same for ``y`` with ``AY``. ``KU = round(2**16 / CH_SIDE)`` (8,192 at
the default). The cell ``(cell_x, cell_y)`` is the centroid on a 64 x 64 grid
over the array.

Window and schedule
-------------------

Correction table and window
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The 64 x 64 correction table has one entry per cell at index
``cell_y*64 + cell_x``, holding a grid column in bits 5:0 and a grid row in
bits 13:8 (12 bits stored). A value of ``GRID`` or more is taken as
``GRID - 1``. This maps the centroid to the grid point ``(gx, gy)`` and undoes
the edge compression of the Anger centroid. The window origin on each axis is
``clamp(g - WIN/2, 0, GRID - WIN)``, with ``WIN/2`` rounded down.

First pass
~~~~~~~~~~

The first pass visits the ``WIN x WIN`` grid points of the window with every
DOI bin, in increasing pattern index: row by row, then column, then DOI bin.
That is ``PASS_LEN`` patterns, one per cycle with no gap.

Distance
~~~~~~~~

For a query ``n`` and a library pattern ``L`` (byte ``c`` of the pattern is
channel ``c``), the distance is the sum over unmasked channels of
``(n[c] - L[c])**2``. The mask is the channel table's mask at the time of the
search. Distances fit in ``DIST_W`` bits.

Selector
~~~~~~~~

The selector orders candidates by the key ``(distance, pattern index)``,
compared as one unsigned number with the distance in the upper bits, so an
exact distance tie goes to the lower pattern index whatever the visiting
order. It keeps the 16 smallest keys of the event. The event's k is
``2**min(kcode, 4)`` (1, 2, 4, 8 or 16), and only the k smallest keys count.
The nearest neighbor is the entry with the smallest key.

Re-centering
~~~~~~~~~~~~

After the first pass, the nearest neighbor's grid point ``(nx, ny)`` is on
the rim if ``nx`` equals the window's first or last column or ``ny`` its first
or last row. If it is on the rim, the new origin is
``clamp(nx - WIN/2, 0, GRID - WIN)`` and the same for ``y``. If the new origin
differs from the old one on either axis, exactly one re-centered pass runs.
Otherwise the event is final, so a corner event whose clamped window cannot
move never loops. A re-centered pass is never re-centered again.

The re-centered pass visits the grid points of the new window that the first
window did not cover, each with every DOI bin, in increasing pattern index.
Its length is ``M = (WIN**2 - ox*oy) * DOI_BINS``, where ``ox`` and ``oy``
are the overlaps of the two windows on each axis (``WIN - |shift|``, at least
0). At the default ``M`` is at most 132. The selector keeps its entries
across both passes, so the result is the k nearest over the union of the two
windows.

Result
~~~~~~

With the k counted entries, ``lk = log2(k)``, ``SX``, ``SY`` and ``SD`` the
sums of their grid columns, rows and DOI bins::

    pos_x   = ((2*SX + k) * 26214 + 2**(lk + 6)) >> (lk + 7)
    pos_y   = ((2*SY + k) * 26214 + 2**(lk + 6)) >> (lk + 7)
    doi     = (SD * 16 + (k >> 1)) >> lk
    quality = distance of the nearest neighbor
    nearest = pattern index of the nearest neighbor

``pos_x`` and ``pos_y`` are the mean grid-point centre ``(g + 0.5) * 1.6 mm``
in Q8.8 mm, and ``doi`` the mean bin in Q2.4. ``recentered`` is set when a
re-centered pass ran.

Time
----

Time uses the hit, unmasked channels of the event. Every stamp first gets its
skew, ``ts = (stamp + sign_extend(skew)) mod 2**20``. Let ``r`` be the
corrected stamp of the lowest-numbered such channel. Each corrected stamp
gets the key ``(ts - r + 2**19) mod 2**20``, and the ``m = min(hits, 4)``
smallest keys are taken (equal keys have equal stamps, so their choice does
not matter). With ``key0`` the smallest, ``t0 = (key0 + r - 2**19) mod 2**20``
and ``D`` the sum of ``key_j - key0`` over the other taken keys::

    m = 1:  t = t0
    m = 2:  t = t0 + ((D + 1) >> 1)
    m = 3:  t = t0 + (((D + 1) * 5592406) >> 24)
    m = 4:  t = t0 + ((D + 2) >> 2)

all modulo ``2**20``. The record's time is ``(t - sign_extend(offset)) mod
2**20``, where ``offset`` is the signed 16-bit time offset table entry of the
nearest pattern index, and ``time_valid`` is 1. With no hit channel the time
is 0 and ``time_valid`` is 0. The keys make the choice wrap-safe while the
event's stamps span less than ``2**19``.

Timing
------

All cycle counts below hold for every parameter set. A beat or record is
counted in the cycle of its handshake.

================ ===================================== ========= =======
Name             Rule                                  Default   Meaning
================ ===================================== ========= =======
``P``            ``17 + NORM_STEPS``                   21        last beat to launch, idle engine
``G``            ``7 + TREE``                          10        last address of a pass to its decision
``L1``           ``P + PASS_LEN - 1 + G + 3``          229       last beat to record, single pass
``II``           ``PASS_LEN + G``                      206       launch to next launch, single pass
``M``            see re-centering                      0 to 132  re-centered pass length
================ ===================================== ========= =======

Schedule of one event
~~~~~~~~~~~~~~~~~~~~~

Let ``t_last`` be the cycle of the event's last beat.

* The energy verdict is made in cycle ``t_last + 5``. An accepted event
  enters the queue order in that cycle.
* Norm takes the event from the head of the queue in cycle ``h``. On an idle
  queue ``h = t_last + 7``. Norm holds one event at a time, from its take until
  its query has been moved from the staging register into the active
  register, which happens in cycle ``a + 4`` for the event launched in cycle
  ``a``. So the next take is no earlier than ``a + 5``.
* The prepared event can launch from cycle ``h + 10 + NORM_STEPS``. Launch ``a`` is the
  first cycle from then on in which the engine is free and a credit was
  available (below). The first address of the pass is issued in cycle ``a``
  and the last in ``a + PASS_LEN - 1``. The event's slot is released in cycle
  ``a``.
* The decision on the first pass is made in cycle ``x1 = a + PASS_LEN - 1 + G``.
  A final event's record is written into the output FIFO in cycle ``x1 + 2``
  and can be taken on ``m_axis`` from cycle ``x1 + 3``.
* A re-centered event issues its second pass from ``x1 + 1`` to ``x1 + M``. The
  second decision is in ``x2 = x1 + M + G``, and the record follows at
  ``x2 + 3`` as above.
* The engine is free for the next launch in the cycle after the final
  decision of the event (``x1 + 1`` or ``x2 + 1``).

Credits
~~~~~~~

The block has 4 output credits, one per output FIFO entry. A launch in cycle
``a`` needs a free credit in cycle ``a - 1`` and takes it in cycle ``a``. The
credit comes back in the cycle its record is taken on ``m_axis``, and a launch
can use it two cycles later. A stalled sink therefore stops launches, never a
pipeline, and the queue then fills and drops.

Port formula
~~~~~~~~~~~~

With the sink always ready the record of an event leaves in cycle::

    record = max(t_last + L1, t_prev + II)           single pass
    record = max(t_last + L1, t_prev + II) + G + M   re-centered

where ``t_prev`` is the cycle of the previous record, or minus infinity for
the first event after reset. Energy-rejected events never enter the queue
order, so they take no part in the formula.

Counters
--------

Every frame is counted once as accepted, at its channel-0 beat, or at the
beat that makes an orphan order error. It leaves the count of frames in
flight through exactly one of: output (its record is taken on ``m_axis``),
dropped (queue full, load mode or disabled), energy rejected, or frame error
(length, truncation or order). In flight is the number of slots in use plus
the number of credits in use, so in every cycle::

    accepted = output + dropped + energy_rejected + frame_errors + in_flight

modulo ``2**32``. The re-centered counter counts the events that ran a
re-centered pass, in the cycle of their first decision.

Library contents
----------------

The library must be built the way the block normalizes events. A pattern's
value for channel ``c`` is ``min(255, round(512 * f))``, with ``f`` the mean
share of channel ``c`` in the light of the events at that grid point and DOI
bin, taken over the unmasked channels only. Masked channels hold 0. A change
of the mask changes every pattern and the correction table, so you must
reload both after changing the mask.
