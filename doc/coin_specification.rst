Coincidence processor specification
===================================

The coincidence processor ``thy_coin_top`` takes the singles of up to 64
detector modules, one AXI4-Stream port per module in the Thyone-PET record
format, and merges them into one stream in time order. It groups the merged
singles into prompt coincidences within a time window, forms delayed
coincidences in a window shifted by a fixed delay for the randoms estimate,
applies a multiples policy and an acceptance table, and sends one 256-bit
record per coincidence pair. It is usable without the Thyone-PET engine. This
document gives every rule that you need to predict the records and the
counters from what the ports took and when. The ports, the registers and the
record layout are in the coincidence processor interface document.

Build parameters
----------------

The block is built for one parameter set, given as the Verilog macros
``THY_COIN_N_STREAMS``, ``THY_COIN_STREAM_DEPTH``, ``THY_COIN_MAX_GROUP`` and
``THY_COIN_OPENER_DEPTH``.

================== ======= =========================== ==============================
Parameter          Default Range                       Meaning
================== ======= =========================== ==============================
``N_STREAMS``      48      2 to 64                     input streams, one per module
``STREAM_DEPTH``   32      8 to 64, a power of two     singles stored per stream
``MAX_GROUP``      8       4 to 16                     singles kept per group
``OPENER_DEPTH``   64      16 to 64                    openers waiting for their
                                                       delayed window
================== ======= =========================== ==============================

================ ===================================== =========
Name             Rule                                  Default
================ ===================================== =========
``P_WAIT``       ``2*N_STREAMS + 8``                   104
``TREE_DEPTH``   ``clog2(N_STREAMS)``                  6
``LAT_FIXED``    ``P_WAIT + 2*TREE_DEPTH + 16``        132
================ ===================================== =========

Time
----

Every time is in TDC LSB. The block keeps a 40-bit local time ``now``, which
advances by ``TICK`` every cycle. Let ``r`` be the first cycle in which
``rst_n`` is high after a reset. Then ``now(r) = 0`` and
``now(c+1) = now(c) + TICK(c)`` modulo ``2**40``, where ``TICK(c)`` is the
register value in cycle ``c``. When a sync is taken in cycle ``c``,
``now(c+1)`` is the value of ``SYNC_HI:SYNC_LO`` instead.

Times wrap at ``2**40``, so every comparison in this document is made on the
signed 40-bit difference. "``a < b``" means that ``b - a`` modulo ``2**40``,
read as a signed number, is positive. The input stamps wrap at ``2**20`` and
are compared the same way on 20 bits.

Ports and checks
----------------

Taking a single
~~~~~~~~~~~~~~~

Each stream ``s`` has a buffer of two singles. Its ``tready`` is high in every
cycle except in reset and in the first cycle after it, so a source is never
held. A single taken in cycle ``c`` is handled as follows:

#. If ``ENABLE`` is 0 in cycle ``c``, the single is dropped (cause disabled).
#. Otherwise, if the buffer of ``s`` holds two singles at the start of cycle
   ``c``, the single is dropped (cause buffer). A grant in cycle ``c`` does not
   make room for a take in the same cycle.
#. Otherwise the single enters the buffer, and its stamp is extended against
   ``now(c)``.

Every dropped single counts in ``CNT_DROPPED[s]`` and in the global counter of
its cause.

The extension uses ``d``, the 20-bit difference ``now(c) - TIME`` modulo
``2**20`` read as a signed number. The extended time is ``now(c) - d`` modulo
``2**40``, so its low 20 bits equal ``TIME``. The single is late when
``d > LATE_LIMIT`` and early when ``d < -LEAD``. Only the take cycle matters,
so a wait in the buffer never changes the verdict.

Arbiter
~~~~~~~

In each cycle ``g`` the arbiter grants one stream whose buffer holds a single
at the start of cycle ``g``. A single taken in cycle ``c`` can be granted from
cycle ``c + 1`` on. The arbiter grants the first such stream at or after the
stream that follows the last one granted (stream 0 after reset), wrapping
from ``N_STREAMS - 1`` to 0. A grant takes the older single of the buffer and
frees its place from cycle ``g + 1``.

Checks
~~~~~~

A granted single is checked in this order, and the first rule that holds
decides:

#. ``TIME_VALID`` is 0: discarded, counted in ``CNT_NO_TIME``.
#. Late: discarded, ``CNT_LATE``.
#. Early: discarded, ``CNT_EARLY``.
#. Out of order: discarded, ``CNT_ORDER``.
#. ``ENERGY < E_LOW`` or ``ENERGY > E_HIGH``: discarded, ``CNT_ENERGY``.
#. The stream's region holds ``STREAM_DEPTH`` singles: dropped (cause region),
   counted in ``CNT_DROP_REGION`` and ``CNT_DROPPED[s]``.
#. Otherwise the single is stored and counted in ``CNT_STORED[s]``.

A single that passes rules 1 to 5 becomes the stream's last accepted single,
whether it is stored or dropped at rule 6. A single is out of order when its
extended time is less than ``max(L, now(c) - LATE_LIMIT - P_WAIT*TICK)``,
where ``L`` is the extended time of the stream's last accepted single and
``c`` its take cycle. The second term changes no verdict of a single that is
not late. It keeps ``L`` from growing old while a stream is idle, so a stream
may be idle for any length of time. A reset, a taken sync and an accepted
write of ``LATE_LIMIT``, ``LEAD`` or ``TICK`` (whatever its byte strobes)
forget ``L`` of every stream, because it belongs to another time base.

Store
~~~~~

A stored single holds one of its stream's ``STREAM_DEPTH`` places from the
cycle it is stored until the merge reads its position, DOI and energy, which
happens when the single leaves the merge tree. Every stored single reaches the
store within ``P_WAIT`` cycles of its take cycle.

Merge
-----

The merged stream contains every stored single exactly once. It is sorted by
extended time, then by stream number, then by the order in which the stream's
singles were taken. The order starts anew at a reset, a taken sync and an
accepted write of ``LATE_LIMIT``, ``LEAD`` or ``TICK``, because the block is
idle then and the time base may change. The merge holds a single back only
until no single that could come before it can still arrive. A single with an extended time ``t`` is
released once every stream has either a stored single after it in this order,
or a bound above ``t``. The bound of a stream with no stored single rises with
``now - LATE_LIMIT - P_WAIT*TICK``, so an idle stream never holds the merge
back for more than the late limit, and a stream whose singles are all
discarded holds it back no longer than an idle one.

The prompt unit and the delayed unit take each merged single in the same
cycle. A single counts in ``CNT_MERGED`` in that cycle.

Prompt groups
-------------

The prompt unit takes merged singles in order. A single that finds no open
group opens one and is its opener, with time ``t0``. A later single with
``t - t0 <= WINDOW`` joins the open group. A single with ``t - t0 > WINDOW``
closes the open group and opens the next one. The window does not extend when
a member joins.

A group also closes without a new single, once every single still to be merged
is known to lie after ``t0 + WINDOW``. This happens within the latency bound
below, so a group never waits for traffic.

A group keeps its first ``MAX_GROUP`` members in merged order. Further members
count in ``CNT_OVERFLOW`` and still count in the group size. When a group
closes, its size is added to ``CNT_MEMBERS``, and it is counted by size:

======= ================= ===================================================
Size    Counter           Records
======= ================= ===================================================
1       ``CNT_LONE``      none
2       ``CNT_PAIRS``     one if the pair is accepted, else ``CNT_REFUSED``
3 or    ``CNT_MULTIPLES`` by ``POLICY`` (below)
more
======= ================= ===================================================

A single is a member of the open group from the cycle in which it is merged,
so ``CNT_MERGED`` equals ``CNT_MEMBERS`` plus the size of the open group in
every cycle.

Delayed groups
--------------

Every opener of a prompt group also opens a delayed window
``[t0 + DELAY, t0 + DELAY + WINDOW]``, both ends included. The delayed group
of an opener is the opener together with every merged single whose time lies
in that window. The delayed unit keeps the waiting openers in a FIFO and
compares each merged single with the oldest:

* a single before the oldest opener's window joins no delayed group;
* a single inside it joins that delayed group;
* a single after it closes that delayed group, the opener leaves the FIFO, and
  the single is compared again with the next opener.

An opener's delayed group also closes without a new single, once every single
still to be merged is known to lie after ``t0 + DELAY + WINDOW``. Openers are
more than ``WINDOW`` apart, so delayed windows never overlap and a single
joins at most one delayed group. A single can be both a prompt member and a
delayed member, and an opener can be a delayed member of an earlier opener.

A delayed group keeps the opener and its first ``MAX_GROUP - 1`` delayed
members. Its size is the opener plus every delayed member, and members past
the kept ones count in ``CNT_DELAYED_OVERFLOW``. A closed delayed group counts
in ``CNT_DELAYED_LONE`` (size 1), ``CNT_DELAYED_PAIRS`` (size 2) or
``CNT_DELAYED_MULTIPLES`` (size 3 or more).

A delayed record always pairs the opener with one delayed member. Two delayed
members are never paired, because they can be a true coincidence of their
own.

Policy and records
------------------

The group order is the merged order. In a delayed group the opener comes
first. A pair is looked up in the acceptance table at row ``a`` and column
``b``, where ``a <= b`` are the two module (stream) numbers. A refused pair
counts in ``CNT_REFUSED`` (prompt) or ``CNT_DELAYED_REFUSED`` (delayed).

================ ============================================= ===============================================
``POLICY``       Prompt group of three or more                 Delayed group of three or more
================ ============================================= ===============================================
``KILL`` (0)     no record, no lookup                          no record, no lookup
``ALL_PAIRS``    every pair ``(i, j)``, ``i < j``, of the kept every pair of the opener with a kept member,
(1)              members, ``(0,1), (0,2), ..., (1,2), ...``    in group order, each looked up
                 in this order, each looked up
``HIGHEST`` (2)  the kept member of highest energy and the     the opener with the kept member of highest
                 kept member of highest energy among the rest, energy, one lookup
                 one lookup
================ ============================================= ===============================================

An energy tie goes to the member earlier in group order. A group of two (a
prompt pair, or an opener with one delayed member) gives one lookup under
every policy. Each accepted pair gives one record. Prompt records leave in
the order of their groups and, within a group, in the order above, and so do
delayed records. The order between prompt and delayed records is free.

Record fields
~~~~~~~~~~~~~

For a pair of singles ``x`` (earlier in group order) and ``y``, let ``tx`` and
``ty`` be their extended times, and in a delayed record let ``ty`` be reduced
by ``DELAY``. Side A of the record is the single with the lower module number
and side B the other. When both have the same module number, A is ``x``.

* ``TIME`` is the low 32 bits of ``tx``.
* ``DT`` is ``tB - tA`` on 20 bits, two's complement.
* ``SIZE`` is the group size, 255 when it is larger.
* ``KIND`` is 0 for a prompt record and 1 for a delayed record.

Flow control
------------

The sink's ``tready`` stops the output FIFO, which stops the pair units, the
prompt and delayed units and the merge, and the regions then fill. A full
region drops at rule 6, so the ports never hold a source. Nothing is lost
between the store and the output. A multiple under ``ALL_PAIRS`` holds the
merged stream for up to one cycle per pair.

The opener FIFO must never fill. At most
``ceil((DELAY + WINDOW + 1) / (WINDOW + 1)) + 1`` openers wait at once, so the
configuration rules below refuse a setting in which that figure exceeds
``OPENER_DEPTH``.

Configuration
-------------

``WINDOW``, ``DELAY``, ``POLICY``, ``LATE_LIMIT``, ``LEAD``, ``TICK``,
``E_LOW``, ``E_HIGH``, ``SYNC_LO``, ``SYNC_HI`` and the acceptance table can
be written only while ``ENABLE`` is 0 and ``STATUS.IDLE`` is 1. A write at
another time is refused with ``pslverr`` and changes nothing.

The rules that join several registers are checked when a write of ``CTRL``
sets ``ENABLE`` while it is 0, so that the registers can be written in any
order. Every failing rule sets its ``STATUS`` bit:

================== ==========================================================
Bit                Rule that must hold
================== ==========================================================
``REFUSED_DELAY``  ``DELAY > WINDOW``
``REFUSED_OPENER`` ``DELAY + WINDOW + 1 <= (OPENER_DEPTH - 1)*(WINDOW + 1)``
``REFUSED_LIMITS`` ``LATE_LIMIT + LEAD < 2**19``
``REFUSED_TICK``   ``TICK > 0``
``REFUSED_POLICY`` ``POLICY`` is 0, 1 or 2
================== ==========================================================

A refused write of ``CTRL`` answers ``pslverr``, sets the bits of the rules it
fails, keeps the other bits and changes nothing else, so ``ENABLE`` stays 0.
A write that sets ``ENABLE`` and passes every rule clears the five bits.

Disable and drain
~~~~~~~~~~~~~~~~~

While ``ENABLE`` is 0 the ports take singles and drop them. Clearing
``ENABLE`` drains the block: singles already taken go on, the stored singles
merge out as ``now`` advances, every prompt and delayed group closes, and
every record leaves. ``STATUS.IDLE`` is 1 when no single, group, opener or
record is held anywhere in the block and ``m_axis_tvalid`` is low. With the
sink ready and nothing held back by an earlier stall, a drain takes about
``(LATE_LIMIT + DELAY + WINDOW)/TICK + LAT_FIXED`` cycles. Singles and records
left by a stall add about one cycle per single and two per record.

Sync
~~~~

A cycle with ``sync`` high is a sync request. It is taken when ``ENABLE`` is 0
and ``STATUS.IDLE`` is 1 in that cycle, and loads ``now`` in the next cycle.
Otherwise it is ignored and sets ``STATUS.SYNC_IGNORED``. A sync in reset is
ignored and flags nothing.

Counters
--------

Every counter is 32 bits and wraps. Two identities hold in every cycle and in
every snapshot:

* ``CNT_TAKEN = CNT_DROP_BUFFER + CNT_DROP_REGION + CNT_DROP_DISABLED +
  CNT_LATE + CNT_EARLY + CNT_ORDER + CNT_NO_TIME + CNT_ENERGY + CNT_MERGED +
  SNAP_HELD``, where ``SNAP_HELD`` is the number of singles taken and neither
  dropped, discarded nor merged;
* ``CNT_MERGED = CNT_MEMBERS + SNAP_OPEN_MEMBERS``.

Also the sum of ``CNT_DROPPED[s]`` over the streams equals the three drop
counters, and the sum of ``CNT_STORED[s]`` equals ``CNT_MERGED`` plus the
stored singles not yet merged. A single counts in ``CNT_TAKEN`` in its take
cycle, in a drop counter of cause disabled or buffer in its take cycle, and in
a discard counter, ``CNT_DROP_REGION`` or ``CNT_STORED[s]`` when it is checked,
within ``P_WAIT`` cycles of its take. A closed delayed group can be counted in
``CNT_DELAYED_LONE``, ``CNT_DELAYED_PAIRS``, ``CNT_DELAYED_MULTIPLES`` and
``CNT_DELAYED_OVERFLOW`` some cycles after its close while traffic goes on,
because one single can close several openers in one cycle. These four
counters are exact whenever ``STATUS.IDLE`` is 1. ``CNT_DELAYED_REFUSED`` and
``CNT_DELAYED_RECORDS`` do not lag.

Record latency
--------------

Let ``close`` be ``t0 + WINDOW`` for a prompt record and
``t0 + DELAY + WINDOW`` for a delayed record, and let ``C0`` be the first
cycle with ``now(C0) - LATE_LIMIT > close``. With ``m_axis_tready`` high from
``C0`` on, the record leaves by cycle

``C0 + LAT_FIXED + S + 2*Q + O``

where ``S`` is the number of singles merged, ``Q`` the number of other records
sent and pair lookups refused, and ``O`` the number of delayed groups closed
in the cycles from ``C0`` until the record leaves. Every cycle past ``LAT_FIXED`` is therefore spent on
other work, so the block never holds a record while it idles. The bound holds
while ``TICK`` and the configuration do not change and no sync is taken, and
the block's bound checker checks it on every group.

When the sink has been ready since reset and the input stays within the
merge rate, the work after ``C0`` is the traffic near the group, and the bound
can be read from the ports. ``S`` is then the number of merged singles with a
time in ``[close - LAT_FIXED*TICK, close]``, ``Q`` the number of other records
and refused lookups of either kind whose group closes in that interval (its
own group's included), and ``O`` the number of openers whose delayed window
closes in it. The testbench checks this form on every record of such a run.
For a lone prompt pair with no other single near it, ``S`` is 2 and ``Q`` and
``O`` are 0, so its record leaves at most 134 cycles after ``C0`` at the
default build, which is 349 ns at 384 MHz.

Reset
-----

There is one clock and one synchronous, active-low reset. Reset clears
``now``, every buffer, pointer, region, group, opener, record, counter and
register (to the reset values of the interface document), and ``ENABLE``.
Singles, groups and records held at reset are lost and counted nowhere. The
RAM contents are not reset and are never read before they are written.
