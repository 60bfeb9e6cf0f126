Design review
=============

The architecture was reviewed before any design work by reviewers who had
only the requirements and the plan. They worked concrete cases through it and
reported faults they could show. A second review of the plan added five more
cases. The tables below keep each failing case, its severity, the fix now in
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
