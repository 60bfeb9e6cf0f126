Coincidence processor interface
===============================

The top module ``thy_coin_top`` has one clock, one reset, ``N_STREAMS`` single
input ports, one record output port, a sync input and an APB port. The build
parameters are set by the Verilog macros of the coincidence processor
specification, which also gives the rules that decide every record and
counter.

Ports
-----

Clock, reset and sync
~~~~~~~~~~~~~~~~~~~~~

=========== ===== ===== ======================================================
Signal      Dir   Width Description
=========== ===== ===== ======================================================
``clk``     in    1     384 MHz clock, every port is synchronous to it
``rst_n``   in    1     synchronous reset, active low, already synchronized
``sync``    in    1     time base load request, one per cycle high
=========== ===== ===== ======================================================

Single inputs (AXI4-Stream slaves)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Stream ``s`` uses bit ``s`` of the valid and ready vectors and bits
``128*s + 127`` to ``128*s`` of the data vector. Stream ``s`` is module ``s``.

======================= ===== ================= ==============================
Signal                  Dir   Width             Description
======================= ===== ================= ==============================
``s_axis_tvalid``       in    ``N_STREAMS``
``s_axis_tready``       out   ``N_STREAMS``     high from the second cycle
                                                after reset, in every cycle
``s_axis_tdata``        in    ``128*N_STREAMS`` one single per beat
======================= ===== ================= ==============================

A single is the Thyone-PET output record. The block reads these fields and
ignores the others:

========= ================ ==================================================
Bits      Field            Use
========= ================ ==================================================
15:0      ``POS_X``        copied to the record
31:16     ``POS_Y``        copied to the record
51:32     ``TIME``         TDC LSB, modulo ``2**20``
52        ``TIME_VALID``   0 discards the single
59:54     ``DOI``          copied to the record
87:68     ``ENERGY``       energy window, ``HIGHEST`` policy, record
========= ================ ==================================================

Record output (AXI4-Stream master)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

===================== ===== ===== ==========================================
Signal                Dir   Width Description
===================== ===== ===== ==========================================
``m_axis_tvalid``     out   1
``m_axis_tready``     in    1
``m_axis_tdata``      out   256   one record per beat
``m_axis_tlast``      out   1     always 1 with ``tvalid``
===================== ===== ===== ==========================================

Control (APB4 slave)
~~~~~~~~~~~~~~~~~~~~

=========== ===== ===== ====================================================
Signal      Dir   Width Description
=========== ===== ===== ====================================================
``psel``    in    1
``penable`` in    1
``pwrite``  in    1
``paddr``   in    12    byte address, bits 1:0 ignored
``pwdata``  in    32
``pstrb``   in    4     byte strobes for writes
``pprot``   in    3     ignored
``prdata``  out   32
``pready``  out   1     high from the second cycle after reset, no wait
                        states
``pslverr`` out   1     set for an unmapped address or a refused write
=========== ===== ===== ====================================================

Reset
-----

While ``rst_n`` is low, and in the first cycle after it rises, every
``s_axis_tready`` and ``pready`` is low and ``m_axis_tvalid`` is low. From the
second cycle after ``rst_n`` rises every port works normally. A single or an
APB access offered in the first cycle after reset is taken one cycle later.
Reset clears everything the specification lists, and ``ENABLE`` is 0
afterwards.

Record
------

Each record is one 256-bit beat. Side A and side B each carry one single in
the same 64-bit layout.

=========== ================ ================================================
Bits        Field            Description
=========== ================ ================================================
31:0        ``TIME``         low 32 bits of the earlier single's extended
                             time, TDC LSB
37:32       ``MODULE_A``     module of side A, the lower number
43:38       ``MODULE_B``     module of side B
63:44       ``DT``           time of B minus time of A, signed, TDC LSB
64          ``KIND``         0 prompt, 1 delayed
72:65       ``SIZE``         group size, 255 when larger
79:73       reserved         0
143:80      side A           single of module A
207:144     side B           single of module B
255:208     reserved         0
=========== ================ ================================================

=========== ================ ================================================
Side bits   Field            Description
=========== ================ ================================================
15:0        ``POS_X``        from the single
31:16       ``POS_Y``        from the single
37:32       ``DOI``          from the single
57:38       ``ENERGY``       from the single
63:58       reserved         0
=========== ================ ================================================

Registers
---------

Registers are 32 bits wide. Writes to a read-only register are ignored
without an error. An access to an address not in the table sets ``pslverr``
and reads 0. Bits not listed read 0. Write strobes apply to the writable
registers byte by byte. A register read returns the value at the start of the
cycle before its access cycle, its setup cycle unless the access waited for
``pready`` after reset, and a written register holds its new value from the
next cycle. A read in the access after a write therefore returns the written
value, while a change in the read's setup cycle, such as an ignored sync or
``STATUS.IDLE`` rising, shows only in the next read.

=========== ========================== ====== ===============================
Offset      Name                       Access Fields and reset value
=========== ========================== ====== ===============================
0x000       ``ID``                     RO     0x54484331 (``THC1``)
0x004       ``PARAM``                  RO     6:0 ``N_STREAMS``,
                                              14:8 ``STREAM_DEPTH``,
                                              20:16 ``MAX_GROUP``,
                                              30:24 ``OPENER_DEPTH``
0x008       ``CTRL``                   RW     0 ``ENABLE``, 1 ``SNAPSHOT``
0x00C       ``STATUS``                 RO/W1C 0 ``IDLE`` (reset 1),
                                              1 ``ENABLED``,
                                              2 ``SYNC_IGNORED`` (W1C),
                                              8 ``REFUSED_DELAY``,
                                              9 ``REFUSED_OPENER``,
                                              10 ``REFUSED_LIMITS``,
                                              11 ``REFUSED_TICK``,
                                              12 ``REFUSED_POLICY``
0x010       ``WINDOW``                 config 15:0, reset 256
0x014       ``DELAY``                  config 19:0, reset 2,048
0x018       ``POLICY``                 config 1:0, reset 0 (``KILL``)
0x01C       ``LATE_LIMIT``             config 19:0, reset 262,144
0x020       ``LEAD``                   config 19:0, reset 4,096
0x024       ``TICK``                   config 7:0, reset 128
0x028       ``E_LOW``                  config 19:0, reset 0
0x02C       ``E_HIGH``                 config 19:0, reset 0xFFFFF
0x030       ``SYNC_LO``                config 31:0, reset 0
0x034       ``SYNC_HI``                config 7:0, reset 0
0x040       ``CNT_TAKEN``              RO     snapshot
0x044       ``CNT_DROP_BUFFER``        RO     snapshot
0x048       ``CNT_DROP_REGION``        RO     snapshot
0x04C       ``CNT_DROP_DISABLED``      RO     snapshot
0x050       ``CNT_LATE``               RO     snapshot
0x054       ``CNT_EARLY``              RO     snapshot
0x058       ``CNT_ORDER``              RO     snapshot
0x05C       ``CNT_NO_TIME``            RO     snapshot
0x060       ``CNT_ENERGY``             RO     snapshot
0x064       ``CNT_MERGED``             RO     snapshot
0x068       ``CNT_MEMBERS``            RO     snapshot
0x06C       ``CNT_LONE``               RO     snapshot
0x070       ``CNT_PAIRS``              RO     snapshot
0x074       ``CNT_MULTIPLES``          RO     snapshot
0x078       ``CNT_OVERFLOW``           RO     snapshot
0x07C       ``CNT_REFUSED``            RO     snapshot
0x080       ``CNT_PROMPT_RECORDS``     RO     snapshot
0x084       ``CNT_DELAYED_LONE``       RO     snapshot
0x088       ``CNT_DELAYED_PAIRS``      RO     snapshot
0x08C       ``CNT_DELAYED_MULTIPLES``  RO     snapshot
0x090       ``CNT_DELAYED_OVERFLOW``   RO     snapshot
0x094       ``CNT_DELAYED_REFUSED``    RO     snapshot
0x098       ``CNT_DELAYED_RECORDS``    RO     snapshot
0x09C       ``SNAP_HELD``              RO     snapshot
0x0A0       ``SNAP_OPEN_MEMBERS``      RO     snapshot
0x0A4       ``SNAP_NOW_LO``            RO     snapshot, ``now`` 31:0
0x0A8       ``SNAP_NOW_HI``            RO     snapshot, ``now`` 39:32
0x400+4*s   ``CNT_STORED[s]``          RO     snapshot, ``s < N_STREAMS``
0x500+4*s   ``CNT_DROPPED[s]``         RO     snapshot, ``s < N_STREAMS``
0x800+8*a   ``ACCEPT[a]`` low word     config bit ``b`` is pair ``(a, b)``,
                                              ``a < N_STREAMS``, reset 1
0x804+8*a   ``ACCEPT[a]`` high word    config bit ``b`` is pair
                                              ``(a, 32 + b)``, reset 1
=========== ========================== ====== ===============================

``config`` registers are read-write under the configuration rule of the
specification: a write is refused with ``pslverr`` unless ``ENABLE`` is 0 and
``STATUS.IDLE`` is 1. Bits of ``ACCEPT`` for columns at or above
``N_STREAMS`` read 0 and ignore writes. The reset values of ``ACCEPT`` are 1
for every column below ``N_STREAMS``, so every pair is accepted.

``SNAPSHOT`` acts when written with 1 and always reads 0. Every write to
``CTRL`` with ``pstrb[0]`` set also writes ``ENABLE``, so a write that sets
``SNAPSHOT`` must carry the current ``ENABLE``. A write with ``pstrb[0]``
clear changes nothing. A write that sets ``ENABLE`` while it is 0 is checked
against the configuration rules of the specification. A write that fails a
rule answers ``pslverr``, sets the failing rules' bits, and changes nothing
else, so its ``SNAPSHOT`` bit does not act either.

``ENABLED`` equals ``ENABLE``. ``SYNC_IGNORED`` is set by an ignored sync and
cleared by a write of 1 to bit 2 of ``STATUS``. Other ``STATUS`` bits ignore
writes, and a ``STATUS`` write is never refused.

The counter registers read the values copied by the last ``SNAPSHOT``. A
snapshot copies every counter, ``SNAP_HELD``, ``SNAP_OPEN_MEMBERS`` and
``now`` as they stood at the start of the write's access cycle, so every
snapshot satisfies the counter identities of the specification.

Requests that meet
------------------

=============================================== ===============================
Case                                            Outcome
=============================================== ===============================
Two streams with singles of equal time          the lower stream number is
                                                merged first
Equal times within one stream                   merged in take order
A single equal to its stream's bound, or taken  merged in the order of the
just as the bound rises past it                 specification, never late
                                                unless its take found it late
A take on a stream whose buffer is full, in the dropped (cause buffer)
cycle its older single is granted
Sync in the cycle of a ``CTRL`` write           judged with ``ENABLE`` and
                                                ``IDLE`` as they were at the
                                                start of the cycle, and both
                                                act
Sync in the cycle of a ``LATE_LIMIT``,          both act, and the last accepted
``LEAD`` or ``TICK`` write                      times are forgotten
Ignored sync in the cycle of a write that       ``SYNC_IGNORED`` stays set
clears ``SYNC_IGNORED``
Configuration write while draining              refused with ``pslverr``
Configuration write in the next access after a  accepted if ``IDLE`` is 1 in
write that clears ``ENABLE``                    its access cycle, refused
                                                otherwise
Snapshot in a cycle with counter events         the snapshot holds the counts
                                                at the start of the cycle
Read in the access after a write to the same    returns the written value
register
Ignored sync or change of ``IDLE`` in the       the read returns the bit as it
setup cycle of a ``STATUS`` read                was at the start of the setup
                                                cycle
Prompt and delayed records ready in the same    the order between the two kinds
cycle                                           is free, each kind keeps its
                                                own order
APB access in the first cycle after reset       taken one cycle later
=============================================== ===============================
