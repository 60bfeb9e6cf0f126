Histogrammer interface
======================

The top module ``thy_hist_top`` has one clock, one reset, a record input port,
a ``frame`` input, an AXI4 master port to the sinogram memory, an APB port and
an interrupt output. The build parameters are set by the Verilog macros of the
histogrammer specification, which also gives the rules that decide every bin,
memory word, bank state and counter.

Ports
-----

Clock, reset, frame and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=========== ===== ===== ======================================================
Signal      Dir   Width Description
=========== ===== ===== ======================================================
``clk``     in    1     384 MHz clock, every port is synchronous to it
``rst_n``   in    1     synchronous reset, active low, already synchronized;
                        it must also reset the memory side of ``m_axi``
``frame``   in    1     swap request, high for one cycle per request
``irq``     out   1     high while any enabled interrupt status bit is set
=========== ===== ===== ======================================================

Record input (AXI4-Stream slave)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

===================== ===== ===== ==========================================
Signal                Dir   Width Description
===================== ===== ===== ==========================================
``s_axis_tvalid``     in    1
``s_axis_tready``     out   1
``s_axis_tdata``      in    256   one coincidence record per beat
``s_axis_tlast``      in    1     ignored
===================== ===== ===== ==========================================

The record is the coincidence processor's record. The block reads these fields
and ignores the others:

=========== ================ ================================================
Bits        Field            Use
=========== ================ ================================================
31:0        ``TIME``         ``TIME_FIRST`` and ``TIME_LAST`` of the bank
37:32       ``MODULE_A``     module of side A
43:38       ``MODULE_B``     module of side B
63:44       ``DT``           time of B minus time of A, signed, TDC LSB
64          ``KIND``         0 prompt, 1 delayed
95:80       ``POS_X`` A      Q8.8 mm in module A's frame
111:96      ``POS_Y`` A      Q8.8 mm in module A's frame
117:112     ``DOI`` A        Q2.4 bins
159:144     ``POS_X`` B      Q8.8 mm in module B's frame
175:160     ``POS_Y`` B      Q8.8 mm in module B's frame
181:176     ``DOI`` B        Q2.4 bins
=========== ================ ================================================

Memory (AXI4 master)
~~~~~~~~~~~~~~~~~~~~

================= ===== ===== ================================================
Signal            Dir   Width Description
================= ===== ===== ================================================
``m_axi_awid``    out   7     entry number, or 127 for a clear burst
``m_axi_awaddr``  out   40    byte address, 16-byte aligned
``m_axi_awlen``   out   8     0 for a table write, 15 for a clear burst
``m_axi_awsize``  out   3     4 (16 bytes)
``m_axi_awburst`` out   2     INCR
``m_axi_awvalid`` out   1
``m_axi_awready`` in    1
``m_axi_wdata``   out   128
``m_axi_wstrb``   out   16    all ones
``m_axi_wlast``   out   1
``m_axi_wvalid``  out   1
``m_axi_wready``  in    1
``m_axi_bid``     in    7
``m_axi_bresp``   in    2     OKAY, or an error (SLVERR, DECERR)
``m_axi_bvalid``  in    1
``m_axi_bready``  out   1     high from the second cycle after reset
``m_axi_arid``    out   7     entry number
``m_axi_araddr``  out   40    byte address, 16-byte aligned
``m_axi_arlen``   out   8     0
``m_axi_arsize``  out   3     4 (16 bytes)
``m_axi_arburst`` out   2     INCR
``m_axi_arvalid`` out   1
``m_axi_arready`` in    1
``m_axi_rid``     in    7
``m_axi_rdata``   in    128
``m_axi_rresp``   in    2
``m_axi_rlast``   in    1     ignored, every read is one beat
``m_axi_rvalid``  in    1
``m_axi_rready``  out   1     low while the data RAM's write port is busy
================= ===== ===== ================================================

W beats follow the order of their AW. A W beat may be offered before, with or
after its AW. No transaction crosses a 4 KB boundary.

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
``pstrb``   in    4     ignored, every write writes the whole register
``pprot``   in    3     ignored
``prdata``  out   32
``pready``  out   1     high from the second cycle after reset, no wait states
``pslverr`` out   1     set for an unmapped address or a refused write
=========== ===== ===== ====================================================

Reset
-----

While ``rst_n`` is low, and in the first cycle after it rises,
``s_axis_tready``, ``m_axi_bready``, ``m_axi_rready`` and ``pready`` are low and
every ``m_axi`` valid is low. From the second cycle after ``rst_n`` rises every
port works normally, so a record or an APB access offered in the first cycle
after reset is taken one cycle later.

Registers
---------

Registers are 32 bits wide. Writes to a read-only register are ignored without
an error. A read of a WO register returns 0 without an error. An access to an
address not in the table sets ``pslverr`` and reads 0. Bits not listed read 0.
A read returns the register's value as it stood at the start of the cycle
before its access cycle, so a change at the end of that cycle shows only in the
next read. A written register holds its new value from the cycle after the
access. Registers marked C can be written only while ``ENABLE`` is 0 and the
block is idle (``STATUS.IDLE``); another write to them is refused with
``pslverr``.

=========== ======================== ====== ====================================
Offset      Name                     Access Fields and reset value
=========== ======================== ====== ====================================
0x000       ``ID``                   RO     0x54484831 (``THH1``)
0x004       ``PARAM``                RO     6:0 ``PENDING``, 8 ``BIN_W`` is 32,
                                            23:16 ``RINGS_MAX``
0x008       ``CTRL``                 RW     0 ``ENABLE``, 1 ``BANK``,
                                            2 ``PROMPT``, 3 ``DELAYED``,
                                            4 ``SWAP`` (write 1, reads 0),
                                            5 ``SNAPSHOT`` (write 1, reads 0);
                                            reset 0
0x00C       ``CLEAR``                WO     0 clear bank 0, 1 clear bank 1
0x010       ``STATUS``               RO     0 ``IDLE``, 1 active bank,
                                            2 swap pending, 6:4 bank 0 state,
                                            10:8 bank 1 state, 16 ``ALIGN``,
                                            17 ``OVERLAP``, 18 ``STRIDE``,
                                            19 ``BANK``, 20 bank 0 error,
                                            21 bank 1 error, 22 ``PROTOCOL``
0x014       ``IRQ_STATUS``           W1C    0 bank 0 closed, 1 bank 1 closed,
                                            2 bank 0 clean, 3 bank 1 clean,
                                            4 bus error, 5 overrun,
                                            6 protocol error
0x018       ``IRQ_ENABLE``           RW     same bits as ``IRQ_STATUS``
0x040       ``MODULE_SELECT``        RW     5:0 module of the next table write
0x044       ``MODULE_ORIGIN_X``      RW     19:0 signed, 1/1024 mm
0x048       ``MODULE_ORIGIN_Y``      RW     19:0 signed, 1/1024 mm
0x04C       ``MODULE_AXIS``          RW     15:0 ``AXIS_X``, 31:16 ``AXIS_Y``,
                                            signed Q1.14
0x050       ``MODULE_DEPTH``         RW     15:0 ``DEPTH_X``,
                                            31:16 ``DEPTH_Y``, signed Q1.14
0x054       ``MODULE_AXIAL``         RW     19:0 ``AXIAL`` signed, 1/1024 mm,
                                            31 ``Y_NEGATE``
0x058       ``MODULE_WRITE``         WO C   any value writes the five
                                            registers above into entry
                                            ``MODULE_SELECT``
0x060       ``MODULE_ENABLE_LO``     RW C   module 0 to 31 enable bits
0x064       ``MODULE_ENABLE_HI``     RW C   module 32 to 63 enable bits
0x070       ``PLANE_SELECT``         RW     7:0 plane table entry
0x074       ``PLANE_DATA``           WO C   15:0 ``PLANE_OFFSET`` signed,
                                            31 valid, written into the
                                            selected entry
0x080       ``DOI_SCALE``            RW C   11:0 signed, 1/1024 mm per DOI LSB
0x084       ``DOI_OFFSET``           RW C   17:0 signed, 1/1024 mm
0x088       ``ANGLES``               RW C   9:0, 1 to 1023; reset 1
0x08C       ``RADIAL``               RW C   9:0
0x090       ``RADIAL_SCALE``         RW C   23:0
0x094       ``RADIAL_CENTER``        RW C   15:0 signed
0x098       ``RINGS``                RW C   7:0, at most ``RINGS_MAX``
0x09C       ``Z_MIN``                RW C   21:0 signed, 1/1024 mm
0x0A0       ``RING_SCALE``           RW C   23:0
0x0A4       ``TOF_BINS``             RW C   7:0
0x0A8       ``TOF_SCALE``            RW C   23:0
0x0AC       ``TOF_CENTER``           RW C   15:0 signed
0x0B0       ``TOF_DT_SCALE``         RW C   23:0
0x0C0       ``KIND_STRIDE``          RW C   bytes
0x0C4       ``TOF_STRIDE``           RW C   bytes
0x0C8       ``PLANE_STRIDE``         RW C   bytes
0x0CC       ``ANGLE_STRIDE``         RW C   bytes
0x0D0       ``BANK0_BASE_LO``        RW C   address bits 31:0
0x0D4       ``BANK0_BASE_HI``        RW C   7:0 address bits 39:32
0x0D8       ``BANK1_BASE_LO``        RW C   address bits 31:0
0x0DC       ``BANK1_BASE_HI``        RW C   7:0 address bits 39:32
0x0E0       ``BANK_SIZE_LO``         RW C   size bits 31:0, bytes
0x0E4       ``BANK_SIZE_HI``         RW C   7:0 size bits 39:32
0x100       ``CNT_DISCARDED``        RO     records taken while disabled
0x104       ``CNT_SWAPS``            RO     swaps taken
0x108       ``CNT_SWAP_IGNORED``     RO     requests while disabled
0x10C       ``CNT_OVERRUNS``         RO     requests while a swap is pending
0x110       ``CNT_SWAP_CANCELLED``   RO     pending swaps cancelled
0x114       ``CNT_HELD_CYCLES``      RO     cycles with a swap pending
0x118       ``CNT_PROTOCOL_ERRORS``  RO     responses with nothing outstanding
0x11C       ``CNT_CLEAR_ERRORS``     RO     clears that ended with an error
0x200       bank 0 frame counters    RO     see below
0x280       bank 1 frame counters    RO     see below
=========== ======================== ====== ====================================

A write of ``ANGLES`` of 0, or of ``RINGS`` above ``RINGS_MAX``, or of
``PLANE_DATA`` while ``PLANE_SELECT`` is ``PLANE_ENTRIES`` or more, is refused
with ``pslverr``. ``ANGLES`` resets to 1, so it always holds a legal count, and
a block enabled without a write of ``ANGLES`` bins every record at angle 0. The
module and plane tables cannot be read back. The module table's staging
registers read as written.

While ``ENABLE`` is 0 the active-bank bit of ``STATUS`` holds the bank last
made active, 0 after reset. An event in the cycle of a write of 1 to its
``IRQ_STATUS`` bit leaves the bit set.

The ``CTRL`` rules are these. A write that finds ``ENABLE`` at 1 must keep
``BANK``, ``PROMPT`` and ``DELAYED`` or it is refused, so you disable the block
with the same three bits. A write that sets
``ENABLE`` from 0 is refused unless the block is idle and every joint rule of
the specification holds. ``SWAP`` requests a swap only in a write that finds
``ENABLE`` at 1 and keeps it at 1. In any other write a ``SWAP`` bit of 1 is
counted as ignored. ``SNAPSHOT`` is taken in every write that is not refused.
A refused write has no other effect.

Frame counters
~~~~~~~~~~~~~~

Bank ``b`` has its counters at ``0x200 + 0x80*b``. They count the bank's frame
from the cycle in which it last became active.

======= ======================= ============================================
Offset  Name                    Counts
======= ======================= ============================================
0x00    ``RECORDS``             records accepted into the bank
0x04    ``PROMPT``              prompt records binned
0x08    ``DELAYED``             delayed records binned
0x0C    ``REJECT_KIND``         records of a disabled kind
0x10    ``REJECT_MODULE``       equal or disabled modules
0x14    ``REJECT_POINT``        equal transaxial points
0x18    ``REJECT_RING``         a ring out of range
0x1C    ``REJECT_PLANE``        no valid plane
0x20    ``REJECT_RADIAL``       radial bin out of range
0x24    ``REJECT_TOF``          TOF bin out of range
0x28    ``REJECT_RANGE``        offset at or past ``BANK_SIZE``
0x2C    ``WRITTEN``             increments written with an OKAY response
0x30    ``SATURATED``           increments that did not fit under ``BIN_MAX``
0x34    ``LOST``                increments lost to error responses
0x38    ``TIME_FIRST``          ``TIME`` of the first record
0x3C    ``TIME_LAST``           ``TIME`` of the last record
0x40    ``OUTSTANDING``         the bank's outstanding count
======= ======================= ============================================

Memory layout of a bank
-----------------------

A bank is ``BANK_SIZE`` bytes from ``BANK_BASE``. Bin ``(kind, tof, plane,
angle, radial)`` is the ``BIN_W``-bit little-endian value at byte offset
``kind*KIND_STRIDE + tof*TOF_STRIDE + plane*PLANE_STRIDE + angle*ANGLE_STRIDE
+ radial*BIN_BYTES``. The strides are free, so you choose the order of the
dimensions and any padding. A dense layout is shown below.

Configuring a scanner
---------------------

The histogrammer knows nothing of a scanner beyond its registers. You describe
every module by a local frame in the module table, the crystal depth by the DOI
scale, and the sinogram by its scales, plane table and strides. Lengths are in
1/1024 mm and the vectors are Q1.14. ``K = 1.6467602`` is the gain of the
22-stage CORDIC of the histogrammer specification, which the radial and TOF
scales absorb. ``python3 dv/hist/model/scanner.py`` prints every value below
for the default scanner.

Module table
~~~~~~~~~~~~

Place each module's origin at the corner of its sensor face where ``POS_X`` and
``POS_Y`` are 0. ``AXIS`` is the unit vector of the module's ``POS_X``
direction in the transaxial plane, ``DEPTH`` the unit vector from the sensor
face into the crystal, and ``AXIAL`` the axial coordinate of ``POS_Y`` = 0.
Set ``Y_NEGATE`` when ``POS_Y`` runs against the scanner's axis. For a flat
module at angle ``theta`` around the axis, with inscribed radius ``R``, crystal
depth ``D`` and face width ``W`` (all in mm):

================== =============================================================
Register           Value
================== =============================================================
``ORIGIN_X``       ``round(1024 * ((R + D) * cos(theta) + W/2 * sin(theta)))``
``ORIGIN_Y``       ``round(1024 * ((R + D) * sin(theta) - W/2 * cos(theta)))``
``AXIS_X``         ``round(16384 * -sin(theta))``
``AXIS_Y``         ``round(16384 * cos(theta))``
``DEPTH_X``        ``round(16384 * -cos(theta))``
``DEPTH_Y``        ``round(16384 * -sin(theta))``
``AXIAL``          ``round(1024 * z0)``, where ``z0`` is the axial position of
                   the module's ``POS_Y`` = 0 edge
================== =============================================================

Enable exactly the modules you wrote. A record that names a module whose enable
bit is 0 is rejected, because the table RAM is not reset.

DOI
~~~

The depth of a single is ``DOI_SCALE * DOI + DOI_OFFSET`` from the sensor face,
with ``DOI`` in Q2.4 bins. For ``B`` bins over a crystal of ``D`` mm, and the
depth taken at the middle of a bin:

.. code-block:: text

    DOI_SCALE  = round(1024 * D / B / 16)
    DOI_OFFSET = round(1024 * D / B / 2)

Scales
~~~~~~

Choose a radial bin of ``w`` mm, a ring pitch of ``p`` mm, a TOF bin of ``b``
mm along the LOR and a TDC LSB of ``t`` ns, with ``c = 299.792458`` mm/ns.
Each scale must fit 24 bits, so ``w`` and ``b`` must be at least 0.61 mm.

================== ===========================================================
Register           Value
================== ===========================================================
``RADIAL_SCALE``   ``round(2**24 / (K * w))``
``RADIAL_CENTER``  ``RADIAL / 2``, for a field of view centred on the axis
``RING_SCALE``     ``round(2**20 / p)``
``Z_MIN``          ``round(1024 * z)``, where ``z`` is the axial edge of ring 0
``TOF_SCALE``      ``round(2**24 / (K * b))``
``TOF_CENTER``     ``TOF_BINS / 2``, rounded down
``TOF_DT_SCALE``   ``round(16 * 2**16 * K * c * t / 2)``
================== ===========================================================

``ANGLES`` bins cover ``[0, pi)`` with no scale. A ``TOF_SCALE`` of 0 puts
every record in TOF bin ``TOF_CENTER``, which you can use for a non-TOF
sinogram.

Plane table
~~~~~~~~~~~

Group ring differences into segments of ``S`` differences (the span, odd),
with segment 0 holding ``-(S-1)/2`` to ``(S-1)/2`` and segment ``k``
holding ``k*S - (S-1)/2`` to ``k*S + (S-1)/2`` and its negative, up to the
largest ring difference you keep. Number the segments 0, +1, -1, +2, -2 and so
on, and let ``start`` be the first plane of a segment and ``d0`` the least
``|d|`` in it. A segment holds ``2*RINGS - 1 - 2*d0`` planes, and every
difference ``d`` of it gets the entry:

.. code-block:: text

    entry       = d + RINGS_MAX - 1
    PLANE_DATA  = (start - d0) & 0xFFFF | 1 << 31

Leave the entries of the differences you drop invalid, so that their records
are rejected (``PLANE``). ``PLANES`` is the sum of the segment sizes.

Strides
~~~~~~~

A dense layout of ``KINDS`` kinds (1 when delayed records are not kept, with
``KIND_STRIDE`` 0) uses:

.. code-block:: text

    ANGLE_STRIDE = RADIAL * BIN_BYTES
    PLANE_STRIDE = ANGLES * ANGLE_STRIDE
    TOF_STRIDE   = PLANES * PLANE_STRIDE
    KIND_STRIDE  = TOF_BINS * TOF_STRIDE
    BANK_SIZE    = KINDS * KIND_STRIDE rounded up to 4,096 bytes

Default scanner
~~~~~~~~~~~~~~~

The default scanner has two rings of 24 modules of 51.2 x 51.2 x 15 mm LYSO
at an inscribed radius of 194.4 mm, read out as the Thyone-PET positioning
engine does, with DOI in four bins and bin 0 at the sensor face. Module
``m = 24*r + j`` is at ``theta = 2*pi*j/24`` in ring ``r``. Its sensor face is
at 209.4 mm from the axis. The time LSB is 2.604 ns / 128 (20.3 ps).

================== =================== =========================================
Register           Value               Meaning
================== =================== =========================================
``DOI_SCALE``      240                 3.75 mm per DOI bin
``DOI_OFFSET``     1,920               bin centres at 1.875 mm and on
``ANGLES``         384                 pi/384 per angle bin
``RADIAL``         192                 2.0 mm bins, plus and minus 192 mm
``RADIAL_SCALE``   5,094,007
``RADIAL_CENTER``  96
``RINGS``          32                  3.2 mm rings
``Z_MIN``          -52,429             -51.2 mm
``RING_SCALE``     327,680
``TOF_BINS``       17                  24.4 mm bins (8 LSB), plus and minus
                                       207 mm
``TOF_SCALE``      417,617
``TOF_CENTER``     8
``TOF_DT_SCALE``   5,265,650
``ANGLE_STRIDE``   384                 at ``BIN_W`` 16
``PLANE_STRIDE``   147,456
``TOF_STRIDE``     103,661,568         703 planes of span 3, every ring
                                       difference up to 31
``KIND_STRIDE``    1,762,246,656
``BANK_SIZE``      3,524,493,312       3.3 GiB per bank, prompt and delayed
================== =================== =========================================

The module table of ring 0 is below. Ring 1 has the same entries with
``AXIAL`` 0, and ring 0 has ``AXIAL`` -52,429 (-51.2 mm). ``Y_NEGATE`` is 0
for every module. The origins are signed values in 1/1024 mm, and ``AXIS`` and
``DEPTH`` hold the Y component in bits 31:16 and the X component in bits 15:0.

====== ============ ============ ============== ==============
Module ``ORIGIN_X`` ``ORIGIN_Y`` ``AXIS``       ``DEPTH``
====== ============ ============ ============== ==============
0      214,426      -26,214      0x40000000     0x0000C000
1      213,904      30,176       0x3DD2EF70     0xEF70C22E
2      198,805      84,510       0x376DE000     0xE000C893
3      170,158      133,085      0x2D41D2BF     0xD2BFD2BF
4      129,915      172,591      0x2000C893     0xC893E000
5      80,819       200,334      0x1090C22E     0xC22EEF70
6      26,214       214,426      0x0000C000     0xC0000000
7      -30,176      213,904      0xEF70C22E     0xC22E1090
8      -84,510      198,805      0xE000C893     0xC8932000
9      -133,085     170,158      0xD2BFD2BF     0xD2BF2D41
10     -172,591     129,915      0xC893E000     0xE000376D
11     -200,334     80,819       0xC22EEF70     0xEF703DD2
12     -214,426     26,214       0xC0000000     0x00004000
13     -213,904     -30,176      0xC22E1090     0x10903DD2
14     -198,805     -84,510      0xC8932000     0x2000376D
15     -170,158     -133,085     0xD2BF2D41     0x2D412D41
16     -129,915     -172,591     0xE000376D     0x376D2000
17     -80,819      -200,334     0xEF703DD2     0x3DD21090
18     -26,214      -214,426     0x00004000     0x40000000
19     30,176       -213,904     0x10903DD2     0x3DD2EF70
20     84,510       -198,805     0x2000376D     0x376DE000
21     133,085      -170,158     0x2D412D41     0x2D41D2BF
22     172,591      -129,915     0x376D2000     0x2000C893
23     200,334      -80,819      0x3DD21090     0x1090C22E
====== ============ ============ ============== ==============

Against a double-precision computation of the same LORs from the same
register values, 99.98 % of 100,000 records of a 100 mm cylinder get the same
angle, radial, plane and TOF bins, and none differs by more than one bin
(``make test``, case ``accuracy``).

Requests that meet
------------------

================================================ ===============================
Requests                                         Outcome
================================================ ===============================
Two updates of one memory word                   both counted, in FIFO order;
                                                 the second hits the first's
                                                 entry
An update and any table event on its entry in    the specification's table of
one cycle                                        meetings
A table write and a clear burst both waiting     the table write goes first; the
                                                 clear gets one burst after every
                                                 eight table writes
R and B responses of different IDs               order free
A swap request and a clear of the standby bank   the swap waits for the clear
                                                 and is taken at the end of the
                                                 cycle in which the bank is clean
A frame pulse and a ``CTRL.SWAP`` write in one   one request
cycle
A swap request while one is pending              an overrun, merged
A swap request and ``ENABLE`` cleared in one     the request is ignored (counted)
write or cycle                                   and the active bank drains
A ``CLEAR`` write and a bank that is active,     the write is refused
draining or already clearing
A configuration write and ``ENABLE`` 1, a        the write is refused
draining bank, a running clear or records in
flight
A ``SNAPSHOT`` and counted events in the same    the copy holds the counts at
cycle                                            the start of that cycle
================================================ ===============================
