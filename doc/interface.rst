Thyone-PET interface
====================

The top module ``thy_top`` has one clock, four bus ports and no parameters of
its own. The build parameters are set by the Verilog macros described in the
specification. This document gives everything that can be seen at the ports
and the registers. The arithmetic and the cycle counts are in the
specification.

Ports
-----

Clock and reset
~~~~~~~~~~~~~~~

=========== ===== ===== ==================================================
Signal      Dir   Width Description
=========== ===== ===== ==================================================
``clk``     in    1     384 MHz clock, every port is synchronous to it
``rst_n``   in    1     synchronous reset, active low, already synchronized
=========== ===== ===== ==================================================

Event input (AXI4-Stream slave)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

===================== ===== ===== ==========================================
Signal                Dir   Width Description
===================== ===== ===== ==========================================
``s_axis_tvalid``     in    1
``s_axis_tready``     out   1     high from the second cycle after reset
``s_axis_tdata``      in    128   four channels per beat
``s_axis_tuser``      in    12    hit bits and channel number
``s_axis_tlast``      in    1     last beat of a frame
===================== ===== ===== ==========================================

Lane ``i`` (0 to 3) of a beat is ``tdata[32*i +: 32]``, with the raw charge in
bits 11:0 and the TDC stamp in bits 31:12. ``tuser[i]`` is the hit bit of lane
``i`` and ``tuser[11:4]`` the channel number of lane 0. A frame is ``BEATS``
beats, and beat ``b`` carries channels ``4*b`` to ``4*b + 3``. Lanes past
``N_CH`` in the last beat are ignored.

Single output (AXI4-Stream master)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

===================== ===== ===== ==========================================
Signal                Dir   Width Description
===================== ===== ===== ==========================================
``m_axis_tvalid``     out   1
``m_axis_tready``     in    1
``m_axis_tdata``      out   128   one record per beat
``m_axis_tlast``      out   1     always 1 with ``tvalid``
===================== ===== ===== ==========================================

Records leave in the order in which their frames arrived.

Table load port (AXI4 slave)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The port has the full AXI4 channel set with 64-bit data, 24-bit byte
addresses and 4-bit IDs. Every signal name starts with ``s_axi_``.

========= =================================================================
Channel   Signals
========= =================================================================
AW        ``awid[3:0]``, ``awaddr[23:0]``, ``awlen[7:0]``, ``awsize[2:0]``,
          ``awburst[1:0]``, ``awvalid``, ``awready``
W         ``wdata[63:0]``, ``wstrb[7:0]``, ``wlast``, ``wvalid``, ``wready``
B         ``bid[3:0]``, ``bresp[1:0]``, ``bvalid``, ``bready``
AR        ``arid[3:0]``, ``araddr[23:0]``, ``arlen[7:0]``, ``arsize[2:0]``,
          ``arburst[1:0]``, ``arvalid``, ``arready``
R         ``rid[3:0]``, ``rdata[63:0]``, ``rresp[1:0]``, ``rlast``,
          ``rvalid``, ``rready``
========= =================================================================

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
``pslverr`` out   1     set for an unmapped address
=========== ===== ===== ====================================================

Reset
-----

While ``rst_n`` is low, and in the first cycle after it rises,
``s_axis_tready``, ``s_axi_awready``, ``s_axi_wready``, ``s_axi_arready`` and
``pready`` are low, and ``m_axis_tvalid``, ``s_axi_bvalid`` and
``s_axi_rvalid`` are low. From the second cycle after ``rst_n`` rises every
port works normally. A transfer offered in the first cycle after reset is
taken one cycle later.

Reset clears every register, counter and pipeline stage, and ``ENABLE`` is 0
afterwards, so you must enable the block again. The tables (library,
correction, time offset and channel tables) are not reset and keep their
contents while the clock runs. A reset while the load gate is set leaves the
tables undefined, and you must then reload them. After power-up the tables
are undefined until loaded.

A frame cut by reset is not resumed. Its remaining beats arrive with nonzero
channel numbers and are counted as one order error.

Output record
-------------

Each record is one 128-bit beat.

========= ================ ==================================================
Bits      Field            Description
========= ================ ==================================================
15:0      ``POS_X``        mean x of the k neighbors, Q8.8 mm
31:16     ``POS_Y``        mean y of the k neighbors, Q8.8 mm
51:32     ``TIME``         corrected time, TDC LSB, modulo ``2**20``
52        ``TIME_VALID``   0 when the event had no hit, unmasked channel
53        ``RECENTERED``   a re-centered pass ran
59:54     ``DOI``          mean DOI bin of the k neighbors, Q2.4
67:60     ``SAT_COUNT``    saturated channels
87:68     ``ENERGY``       energy sum, zero-extended
101:88    ``NEAREST``      pattern index of the nearest neighbor
126:102   ``QUALITY``      distance of the nearest neighbor, zero-extended
127       reserved         0
========= ================ ==================================================

Registers
---------

Registers are 32 bits wide. Writes to a read-only register are ignored
without an error. An access to an address not in the table sets ``pslverr``
and reads 0. Bits not listed read 0.

=========== ====================== ====== ====================================
Offset      Name                   Access Fields
=========== ====================== ====== ====================================
0x000       ``ID``                 RO     0x54485931
0x004       ``PARAM``              RO     3:0 ``CH_SIDE``, 9:4 ``GRID``,
                                          13:10 ``WIN``, 16:14 ``DOI_BINS``
0x008       ``CTRL``               RW     0 ``ENABLE`` (shadow), 1 ``APPLY``,
                                          2 ``LOAD_REQ``, 3 ``SNAPSHOT``
0x00C       ``STATUS``             RO     0 ``LOAD_READY``, 1 ``IDLE``,
                                          2 ``ENABLED``, 3 ``LOAD_GATE``,
                                          12:8 ``LEVEL``, 18:16 ``CREDITS``
0x010       ``CFG_K``              RW     2:0 ``KCODE`` (shadow)
0x014       ``CFG_E_LOW``          RW     19:0 energy window low (shadow)
0x018       ``CFG_E_HIGH``         RW     19:0 energy window high (shadow)
0x01C       ``ACTIVE``             RO     0 active ``ENABLE``, 6:4 active
                                          ``KCODE``
0x040       ``CNT_ACCEPTED``       RO     snapshot
0x044       ``CNT_OUTPUT``         RO     snapshot
0x048       ``CNT_DROP_FULL``      RO     snapshot
0x04C       ``CNT_DROP_LOAD``      RO     snapshot
0x050       ``CNT_DROP_DISABLED``  RO     snapshot
0x054       ``CNT_ENERGY_REJECT``  RO     snapshot
0x058       ``CNT_ERR_LENGTH``     RO     snapshot
0x05C       ``CNT_ERR_TRUNC``      RO     snapshot
0x060       ``CNT_ERR_ORDER``      RO     snapshot
0x064       ``CNT_RECENTERED``     RO     snapshot
0x068       ``SNAP_IN_FLIGHT``     RO     snapshot
=========== ====================== ====== ====================================

Reset values are 0, except ``CFG_E_HIGH`` which resets to 0xFFFFF.
``ID`` reads the ASCII characters ``THY1`` at every build and carries no
release number, so software tells builds apart by ``PARAM``.

``APPLY`` and ``SNAPSHOT`` act when written with 1 and always read 0. Every
write to ``CTRL`` with ``pstrb[0]`` set also writes ``ENABLE`` and
``LOAD_REQ``, so such a write that sets ``APPLY`` or ``SNAPSHOT`` must carry
their current values. A write with ``pstrb[0]`` clear changes nothing, so its
``APPLY`` and ``SNAPSHOT`` do not act.
``ENABLE``, ``KCODE``, ``E_LOW`` and ``E_HIGH`` are shadow copies. A write of
``APPLY`` copies every shadow into the active set, including a shadow written
by the same access. A ``KCODE`` write of 5, 6 or 7 stores 4, so k is
``2**KCODE``. Write strobes apply to the writable registers byte by byte.

``LEVEL`` is the number of queue slots in use and ``CREDITS`` the number of
output credits in use. ``IDLE`` is 1 when both are 0. ``ENABLED`` is the
active ``ENABLE``. ``LOAD_GATE`` is ``LOAD_REQ`` or a burst on the load port
that was taken while ``LOAD_READY`` was 1, from the cycle after its AW or AR
is taken until its last response, whether the burst was accepted or refused
for its form or address. A burst taken while ``LOAD_READY`` was 0 never sets
the gate, so a stray access outside load mode costs no frames.

A register read returns the value at the start of its access cycle.

The counter registers read the values copied by the last ``SNAPSHOT``. A
snapshot copies every counter and the in-flight count as they stood at the
start of the write's access cycle, so every snapshot satisfies the counter
identity of the specification. The counters are 32 bits and wrap.

Register timing
~~~~~~~~~~~~~~~

Let ``w`` be the cycle of a write's access phase (``psel``, ``penable`` and
``pready`` high).

* A written register holds its new value from cycle ``w + 1``.
* ``APPLY`` makes the new active set visible to frames whose channel-0 beat
  comes in cycle ``w + 2`` or later. Earlier frames keep the old set.
* The load gate follows ``LOAD_REQ`` from cycle ``w + 1``. A frame whose
  channel-0 beat comes in that cycle or later is dropped, and a frame open in
  cycle ``w + 1`` is aborted in that cycle.
* ``LOAD_READY`` is 1 in cycle ``c + 1`` when in cycle ``c`` the load gate was
  set, no slot was in use and no launched event was still to be written to the
  output FIFO. An event written in cycle ``c`` still counts in cycle ``c``, so
  after a last record written in ``x + 2`` the bit rises in ``x + 4`` at the
  earliest. A slot released in cycle ``c`` still counts as in use in cycle
  ``c``. Records waiting in the output FIFO do not hold it off.

Loading tables
--------------

Software loads the tables through the AXI4 slave in load mode:

#. Set ``CTRL.LOAD_REQ``. New frames are dropped and counted as dropped (load
   mode), and every event already queued or in flight finishes with the old
   tables. This needs output credits, so a stalled sink holds the drain.
#. Wait for ``STATUS.LOAD_READY``.
#. Write or read the tables.
#. Clear ``CTRL.LOAD_REQ``. The load gate and ``LOAD_READY`` stay set until
   the burst in progress has completed (its last B or R beat sent), so a
   burst always completes and no event meets a half-written table. Ingest
   takes frames again from the next channel-0 beat after the gate falls.

Address map
~~~~~~~~~~~

=================== ============== ============================== ==========
Table               Base           Entry address                  Entries
=================== ============== ============================== ==========
Library             0x000000       ``p*PAT_STRIDE + byte``        ``LIB_DEPTH``
Correction          0x400000       ``0x400000 + 8*(cy*64 + cx)``  4,096
Time offset         0x500000       ``0x500000 + 8*p``             ``LIB_DEPTH``
Channel             0x600000       ``0x600000 + 8*c``             ``N_CH``
=================== ============== ============================== ==========

``PAT_STRIDE`` is the pattern size ``N_CH`` bytes rounded up to a power of
two (64 at the default). Byte ``c`` of a pattern is channel ``c``. Bytes of a
pattern at ``N_CH`` and above are padding, which ignores writes and reads 0.

Every other table has one entry per 64-bit word:

============ ========================================================
Table        Word layout
============ ========================================================
Correction   5:0 grid column, 13:8 grid row
Time offset  15:0 offset, signed TDC LSB
Channel      11:0 pedestal, 31:16 gain (unsigned Q1.15), 32 mask,
             63:48 time skew (signed TDC LSB)
============ ========================================================

Bits outside these fields ignore writes and read 0. Write strobes apply
byte by byte in every table, so a byte whose strobe is 0 keeps its value.

Bursts
~~~~~~

The port handles one burst at a time, reads and writes alike. While it is
idle, ``awready`` and ``arready`` are both high. When an AW and an AR are
offered in the same cycle both are taken, and the read runs after the write's
B response. Each burst is accepted or refused as a whole in the cycle its AW
or AR is taken. A burst is refused when any of these holds:

* ``LOAD_READY`` was 0 in that cycle;
* the burst type is not INCR or the size is not 8 bytes;
* the address is not a multiple of 8;
* the burst crosses a 4 KB boundary;
* any beat falls outside the entries of the table its first beat addresses.

A refused write takes every W beat, changes nothing and answers with
``bresp`` SLVERR. A refused read returns ``arlen + 1`` beats of zero data with
``rresp`` SLVERR and ``rlast`` on the last. An accepted burst answers OKAY.
The burst length follows ``awlen``, and ``wlast`` is not checked. ``bid`` and
``rid`` return the request's ID.

Requests that meet
------------------

============================================ ================================
Case                                         Outcome
============================================ ================================
AW and AR offered in the same cycle          both taken, the write burst runs
                                             first
APB write of a shadow and ``APPLY`` together  the new shadow value is applied
``LOAD_REQ`` cleared during a burst taken    the burst completes, then the
while ``LOAD_READY`` was 1                   gate falls
``LOAD_REQ`` cleared during a burst taken    the gate falls at once
while ``LOAD_READY`` was 0
AW or AR taken in the cycle after the last   accepted, because ``LOAD_READY``
response of a burst that outlived            falls one cycle after the gate
``LOAD_REQ``
AW taken one cycle before ``LOAD_READY``     refused whole
rises
Slot released by launch or reject in the     not free for a first beat in
cycle of a first beat                        that cycle
Slot of a frame truncated by a channel-0     taken by the new frame
beat
Frame open when the load gate rises          aborted, counted once as dropped
                                             (load mode)
Orphan beat while disabled, in load mode     order error, never a drop
or with the queue full
============================================ ================================
