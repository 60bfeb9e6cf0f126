Design review
=============

The architecture was reviewed before any design work by reviewers who had
only the requirements and the plan. They worked concrete cases through it and
reported faults they could show. A second review of the plan added five more
cases. A third review covered the time-shared normalization lanes before
their RTL was written, and a fourth read the finished RTL for tape-out. The tables below keep each failing case, its severity, the fix now in
the design and the test or run that covers it. Test names are case files in
``dv/tests/cases`` run by ``make test``, unless another target is named.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Event A's energy and saturated count were overwritten in the prepared
       slot by event B before A's record was packed.
     - serious
     - Coarse pushes an event descriptor into a FIFO in ctrl at launch, and
       the packer pops it with the search result.
     - ``back_to_back`` (line-rate events with different energies and
       saturation, every record field compared)
   * - k and the energy window were read live, so an ``APPLY`` during a
       search changed the event in flight.
     - serious
     - Ingest takes the active configuration at each frame's channel-0 beat,
       and k travels with the first-of-event tag.
     - ``k_sweep`` (``APPLY`` landing exactly one and two cycles before a
       channel-0 beat)
   * - The latency reference and the slot release contradicted each other, so
       the model and the RTL dropped different frames in a burst.
     - serious
     - A slot is held until launch, ``T0 = launch - P``, and the port formula
       is given exactly.
     - port formula on every record with the sink ready (testbench),
       launch-to-write assertion in ``thy_top_chk``, exact dropped frames in
       ``back_to_back`` and ``poisson``
   * - A load request halted launches and never drained, and clearing
       ``LOAD_REQ`` in mid-burst exposed a half-written library.
     - serious
     - Load mode gates only ingest, bursts are taken or refused whole, and the
       gate stays until the load port is idle.
     - ``load_midrun``
   * - A frame without ``tlast`` swallowed the next frame.
     - serious
     - A channel-0 beat always starts a new frame.
     - ``directed_frames``, ``corner_orphans``
   * - Flop tables reset while RAM tables did not, so records changed after a
       mid-traffic reset.
     - serious
     - No table is reset, and ``ENABLE`` resets to 0.
     - ``reset_mid`` (re-enable without reload, records match the model)
   * - The time average was wrong across the ``2**20`` wrap and needed a
       divide by 3.
     - serious
     - Keys relative to the first hit stamp, and a constant multiply for
       three hits.
     - ``directed_calib`` (zero to twelve hits, across the wrap)
   * - Library banks and tiles were only right at 8 x 8.
     - serious
     - Banks and tiles are rounded up, with a zero-padded last bank.
     - ``make lint`` and ``make elab`` at four builds, regression at the
       small, large and odd builds
   * - The record holds only the mean of the k neighbors.
     - minor
     - A monitor bound to the selector logs the k entries.
     - ``neighbors.txt`` compared in every test, ``accuracy``
   * - The targets would take most of the CI time.
     - minor
     - 20,000 events in five k blocks at the engine rate, and the Poisson run
       as its own job.
     - ``make test`` (``test-accuracy``, ``test-poisson``)
   * - The channel table exceeded 4,096 bits at 12 x 12.
     - minor
     - The channel tables stay in flops at every size.
     - ``make elab`` at the large build
   * - Calibration was missing from the latency budget.
     - minor
     - ``P`` counts calibration, the verdict and the queue read.
     - port formula on every record
   * - The port formula broke after a sink stall.
     - minor
     - The formula is checked only with the sink ready, and the bound checker
       checks launch to FIFO write always.
     - ``backpressure``, ``thy_top_chk``
   * - Time results were paired with the wrong event after a reject.
     - minor
     - The energy verdict reaches time, which drops the pending result.
     - ``random_k1``, ``corner_rejects_small``
   * - The staged query could be overwritten before dist took it.
     - minor
     - Norm takes the next event only after dist has moved the staged query.
     - ``thy_norm_chk`` and ``thy_dist_chk`` in every test
   * - One DOI bin gave zero-width fields.
     - minor
     - Every field is at least one bit wide.
     - regression at the small build
   * - ``APPLY`` could copy a later shadow write.
     - minor
     - ``APPLY`` copies in the next cycle, including a shadow written by the
       same access.
     - ``k_sweep``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A masked channel rescales the query but not the library, so a
       neighboring pattern wins.
     - serious
     - The specification requires the library to be normalized over the
       unmasked channels and reloaded with the correction table after a mask
       change. The library builder takes the mask.
     - ``directed_calib`` (masked channels with a library built for the mask)
   * - A readout that stopped in mid-frame held a slot, so ``LOAD_READY``
       never rose.
     - serious
     - An open frame is aborted when the load gate rises and counted once as
       dropped (load mode).
     - ``load_midrun``, ``corner_double``
   * - Rejected events ahead of a good event delayed it and broke the port
       formula.
     - serious
     - The energy verdict is made while the frame arrives, so a rejected
       event never enters the queue order.
     - ``corner_rejects_small``, port formula on every record
   * - With a full queue, a channel-0 beat that truncates a frame could be
       taken or dropped.
     - serious
     - The new frame reuses the truncated frame's slot, and a slot released
       by launch or reject is free from the next cycle.
     - ``corner_slot_release``, ``back_to_back``
   * - The rest of a frame cut by reset was both a disabled drop and an order
       error.
     - minor
     - A beat with a nonzero channel number that finds no frame open is
       always an order error.
     - ``corner_orphans``, ``reset_mid``

Time-shared normalization lanes
-------------------------------

The channel path of ``thy_norm`` was rebuilt as 16 lanes that step through
the channels in ``NORM_STEPS = ceil(N_CH/16)`` cycles, which moves ``P`` to
``17 + NORM_STEPS``. The reviewer worked line-rate bursts, rejects next to
good events, a reset during the group steps and a re-centered event followed
by a back-to-back event through the new schedule at the small, default and
large builds, and at 12 x 12 channels with a 5 x 5 window and one DOI bin,
where the occupancy margin is smallest. The schedule held in every case. The
first two rows are faults in what the plan listed as changing with it, and the
last two are hazards that the plan left to the design.

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The model's self-test still expected ``P = 19``, and its reader of
       ``thy_pkg`` could not evaluate a latency that depends on ``N_CH``.
     - minor
     - ``thy_pkg`` keeps ``NORM_LANES`` and ``LAT_NORM_BASE`` as literals,
       and the model computes ``LAT_NORM`` from them for each build.
     - ``make test`` (model self-test, package cross-check)
   * - In a line-rate burst of 30 frames at the default build the later
       launch frees a slot one cycle later, so frame 28 is now dropped and
       frame 29 kept. The plan claimed only the latency changed at the ports.
     - minor
     - Launch cycles, and with them the dropped frames and the drain time,
       follow ``P``. Expected outcomes come from the model with the new
       ``P``.
     - ``back_to_back``, ``norm_burst``
   * - A valid pulse derived from an unreset group index could fire after a
       reset and launch an event that has no frame.
     - minor
     - The valid pulses and every group write come from the reset stage
       chain.
     - ``norm_reset`` (one-cycle reset at each step of the group pipeline)
   * - A constant select of a padding lane is out of range at the small and
       odd builds.
     - minor
     - Padding lanes take constant zero inputs and their writes are left out
       by generate conditions.
     - ``make lint`` at every build, ``norm_lanes``

Review of the finished RTL
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - ``s_axi_arready`` fell in the cycle a manager raised ``s_axi_awvalid``,
       a combinational path from an input to an output that AXI does not
       allow.
     - serious
     - Both address channels are ready whenever the load port is idle. A read
       taken with a write waits in its own registers and runs after the
       write's response.
     - ``corner_axi``, ``corner_load_port`` (AW and AR offered together, the
       testbench requires both taken in one cycle)
   * - ``STATUS.LOAD_GATE`` and the ingest gate read the AXI valid of the
       current cycle, so a register read in the cycle of a take saw a gate
       that the start of the cycle did not have.
     - minor
     - The gate is held from the cycle after a burst is taken.
     - ``corner_load_port`` (STATUS reads beside stray bursts)
   * - A few control registers (the schedule bounds of coarse, the pass
       number of knn, two slot indices of the queue) had no reset, against
       the rule that control state is reset.
     - minor
     - Each is reset.
     - ``reset_mid``, ``corner_reset_edges``
   * - The bound checkers were not linted, and one bind used ``.*``.
     - minor
     - ``make lint`` reads the checkers at every build, and every bind names
       its ports.
     - ``make lint``

Coincidence processor
---------------------

The plan of the coincidence processor was reviewed before its RTL was
written, by a reviewer who had only the requirements, the plan and the
Thyone-PET record layout. Test names in this section are case files in
``dv/tests/cases/coin`` run by ``make test`` (``test-coin-top``).

Each serious finding's case was also run at the default build against a copy
of the RTL with its fix taken out, and failed there on the reference model's
check: ``stall_wrap`` on the take cycles of a port whose ``tready`` fell with a
full buffer, and on the ready assertion with a full region; ``policies`` on
delayed records that paired the true pair; ``sync_jump`` on the records and
``STATUS`` reads after a backward sync; ``closing_bound`` on a multiple that
closed one member short; ``discard_stream`` on records up to 2,391 cycles past
the latency bound. The product RTL passes every one of them.

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A port that lowered ``tready`` while its region was full held a
       single for 7,500 cycles. Its 20-bit lag then passed the late check,
       it was extended to ``2**20`` LSB after the photon, and the stream's
       next good singles became order errors.
     - serious
     - Every port is ready in every cycle out of reset, and a single that
       finds its buffer or region full, or the block disabled, is dropped
       and counted per stream.
     - ``stall_wrap`` (sink stalled until every region fills, sources going
       on past ``2**20`` LSB, then two streams bursting into full port
       buffers, every take cycle checked), ``region_full``
   * - A delayed group of an opener and a true pair X, Y inside its window
       gave the record (X, Y), so a true coincidence also left as a delayed
       record.
     - serious
     - A delayed record always pairs the opener with one delayed member, and
       the policies are defined on that basis.
     - ``policies`` (a true pair inside a delayed window under each policy)
   * - A sync that moved ``now`` back left every last accepted time on the
       old time base, so every later single was an order error. A forward
       jump past ``2**39`` and a raised ``LATE_LIMIT`` failed the same way.
     - serious
     - A reset, a taken sync and an accepted write of ``LATE_LIMIT``,
       ``LEAD`` or ``TICK`` forget every last accepted time and reload every
       floor.
     - ``sync_jump`` (forward past ``2**39``, and backward by less than
       ``2**39`` with no time register written)
   * - The root bound passed a key that the root had popped while the units
       stalled under a multiple, so a group closed early, the pair was lost
       and two delayed windows overlapped.
     - serious
     - Groups close on the closing bound, the smaller of the root bound and
       the time of every key popped and not yet taken.
     - ``closing_bound`` (second single popped during an ``ALL_PAIRS``
       stall, and in the payload stage when the bound rises)
   * - A stream that sent a discarded single every cycle always had a single
       in its port, so its floor never rose and the whole merge stopped.
     - serious
     - The floor rises to ``now - LATE_LIMIT - P_WAIT*TICK`` whenever the
       stream has no stored single in its read path, whatever waits in the
       port.
     - ``discard_stream`` (latency bound checked on every record)
   * - Rules that join registers, checked on each write, refused a legal
       change of ``WINDOW`` and ``DELAY`` in either write order.
     - minor
     - The joint rules are checked when ``ENABLE`` is set, refused with
       ``pslverr`` and a status bit per rule.
     - ``joint_rules``
   * - Multiples were counted per group, so the merged count could not be
       reconciled with the groups.
     - minor
     - ``CNT_MEMBERS`` counts the members of closed prompt groups, and the
       snapshot copies the open group's size.
     - ``snapshots``, identity assertions in ``thy_coin_ctrl_chk``

Histogrammer
------------

The plan of the histogrammer was reviewed before its RTL was written, by a
reviewer who had only the requirements, the plan and the coincidence record
layout. Test names in this section are case files in ``dv/tests/cases/hist``
run by ``make test`` (``test-hist-top``), and the table's unit testbench in
``dv/hist/unit/rmw``. None of the cases has been run against a copy of the RTL
with its fix taken out.

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - One record accepted into bank 0 and a ``frame`` pulse in the next cycle
       closed bank 0 at once, because only the table was counted, so the
       record's write landed after the host had read the frame.
     - serious
     - A per-bank outstanding count rises at acceptance, in the cycle the
       record is taken, and falls when the record is rejected or its
       increment is written, saturated or lost. A bank closes only at zero.
     - ``swap_after_record`` (a swap and a cleared ``ENABLE`` in the cycle
       after one record, the closed image compared)
   * - A reset of the block alone cut a clear burst after 7 of its 16 W
       beats, and the next burst's beats completed the old one in a memory
       that was not reset.
     - serious
     - ``rst_n`` must reset the memory side of the link too. A response with
       nothing outstanding is taken, dropped, counted and flagged.
     - ``reset_mid`` (reset mid-traffic and mid-clear with the memory
       reset, then clear and run), ``stray_response``
   * - A pending swap followed by a cleared ``ENABLE`` held ``tready`` low,
       and a later clear let the swap activate a bank while disabled.
     - serious
     - A bank becomes active only from clean while enabled. Requests while
       disabled are ignored and counted, and clearing ``ENABLE`` cancels a
       pending swap and releases ``tready``.
     - ``pending_disable`` (pending swap then disable, clear, re-enable
       each way, frame pulses while disabled)
   * - A clean bank stayed clean after its base or the size changed, and
       ``CLEAR`` ran before any alignment or overlap check.
     - serious
     - A base write makes its bank dirty and a size write both. ``CLEAR`` is
       refused unless the bases and size are non-zero 4 KB multiples and the
       banks do not overlap.
     - ``base_dirty``, ``config_rules``
   * - A transaction-fair write arbiter gave the table one write in 17 cycles
       during a clear.
     - serious
     - A queued table write goes first, and a waiting clear gets one burst
       after every eight table writes.
     - ``target_random_clear`` (0.251 records per cycle with a clear running),
       the share check of ``dv/hist/unit/axi``
   * - Coordinates at 1/64 mm and 18 micro-rotations flipped more than 0.1 %
       of the bins.
     - minor
     - Points at 1/1024 mm, a 32-bit CORDIC with six guard bits and 22
       micro-rotations.
     - ``accuracy`` (99.982 % of 100,000 records identical)
   * - A one-cycle read-add-write of a RAM macro, and an R return and a write
       back needing the one write port together.
     - minor
     - A two-stage write issue, and ``rready`` low in the write-back cycle.
     - the meeting tests of ``dv/hist/unit/rmw``
   * - Module enable bits in the unreset table RAM let a record naming an
       unwritten module be binned from unknown contents.
     - minor
     - The 64 enable bits are flops cleared by reset.
     - ``unwritten_modules`` (random initial state)
