Design review
=============

The plan of the block was reviewed before design work by reviewers who had only
the requirements and the plan, and a second reading of the plan added three
more cases. Each row gives the failing case as found, its severity, the fix
that is now in the design or the reason for none, and the test or run that
covers it. Test names are cocotb tests under ``dv/tests``.

Findings on the plan
--------------------

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - failing case
     - severity
     - fix
     - covered by
   * - A single ring chosen by magnitude loses about 0.8 dB at 16-QAM and
       2.5 dB at 64-QAM against the floating-point BPS, and two rings still
       lose about 0.25 dB at 64-QAM.
     - high
     - Every cell tries the selected ring and its neighbours in the format's
       own ring order and keeps the smallest metric.
     - ``make sweep`` (16- and 64-QAM, both metrics)
   * - The tracker output depended on where the valid gaps fell, because the
       slope of a beat reached the NCO after a fixed number of cycles.
     - high
     - The error of beat ``t`` updates the frequency exactly before beat
       ``t + D_LOOP``, through a queue in the tracker.
     - ``test_top_stream.test_gap_patterns``
   * - At 8 lanes a held old-epoch beat could be processed with the settings
       of a third epoch, when the old bank was freed a fixed time after the
       switch and reloaded by a second commit during a long gap.
     - high
     - The old bank is freed only when its count of beats in flight is zero in
       both polarizations.
     - ``test_commit_small.test_held_beats_after_switch``
   * - Staging registers were not reset, so a commit after reset loaded stale
       values into the idle bank.
     - medium
     - Reset loads the staging copy with the reset bank.
     - ``test_commit.test_reset_then_commit``,
       ``test_registers.test_reset_values_and_access``
   * - The latency table of the plan did not hold its own stage rule (49 to 52
       cycles against the limit of 48).
     - medium
     - Stages rebuilt to 42 cycles at 128 lanes.
     - ``test_top_config.test_full_rate_latency``, ``make synth``
   * - The symbol FIFO outgrew one register-file macro.
     - medium
     - Depth derived from the stage table, and the RAM wrapper tiles macros in
       width and depth.
     - FIFO overflow and underflow assertions in every top-level test,
       ``make synth`` (macro count)
   * - The first beat after reset unwrapped against a predecessor that never
       existed and raised a false slip and a false tracker error.
     - low
     - Lane 0 of the first beat after reset has a zero step, and that beat
       sends no error.
     - ``test_unwrap.test_first_beat_after_reset``,
       ``test_top_reset.test_reset_mid_traffic``
   * - The cell area was understated by about a factor of three.
     - medium
     - Size estimate restated. Full-size synthesis runs unit by unit.
     - ``make synth``
   * - The radial and angular terms were in different units.
     - medium
     - The weight carries the factor ``(2pi/4096)^2`` in both metrics.
     - bit-exact top-level tests in both metrics, ``make sweep``
   * - Tracker gains that ring or oscillate at the loop delay.
     - low
     - The gain fields are offsets that admit only stable pairs
       (``ki >= kp + 7``).
     - ``test_top_offset.test_offset_ramp`` at the reset and the largest gains

Cases from the second reading
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - failing case
     - severity
     - fix
     - covered by
   * - At 256-QAM a radial error of half a level moves the symbol two rings
       outward, so three candidate rings miss the true ring about a third of
       the time (the fixed-point model lost 3.3 dB against floating point).
     - high
     - Five candidate rings (two either side). The fixed-point model then
       loses 0.40 dB (Euclidean) and 0.24 dB (pMAP) at 256-QAM, and seven
       would lose 0.08 dB. Five were kept for area.
     - ``make sweep`` (256-QAM, printed), ``test_metric.test_formats_random``
   * - An immediate commit on an idle input named a beat a fixed lead ahead
       of the count, so the first beats of the next burst ran under the old
       settings, and a second commit was refused while the first waited.
     - medium
     - The lead of the immediate form is counted in cycles, and the switch
       beat is taken afterwards from the beat counts, so an idle input switches
       on its next valid beat.
     - ``test_commit.test_commit_in_gap``
   * - Ring thresholds left from a larger format were still counted after a
       switch to a smaller one and selected rings that do not exist.
     - high
     - Only the first ``R - 1`` thresholds of the format are counted.
     - ``test_metric.test_stale_thresholds``

Review of the smaller metric cell
---------------------------------

The metric array was later rebuilt around the root form of the angular term
and a registered settings tree with one copy per group of 16 lanes. That
change was reviewed before its RTL in the same way, from the requirements and
the specification alone.

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - failing case
     - severity
     - fix
     - covered by
   * - A settings tree 13 registers deep, as the commit lead allows, still
       held the settings of an earlier commit when the first beat after a
       one-cycle reset reached the metric, so beats 0 to 2 were measured with
       64-QAM thresholds after a reset to 16-QAM.
     - high
     - The tree is bounded by the first beat after reset: at most 10
       registers after the bank register before a stage-1 reader, one more per
       later stage, checked at elaboration. The tree needs no reset.
     - ``test_reset_banks.test_far_banks_reset``,
       ``test_reset_banks.test_far_banks_reset_gaps``
   * - The interface still gave the old latency of 42 and 43 cycles.
     - high
     - Both documents give 44 cycles at 128 lanes and 45 at 8.
     - ``test_top_config.test_full_rate_latency``
   * - One selected copy per setting cannot serve two reading stages: a commit
       of ``metric_shift`` from 4 to 5 at full rate needs 5 in stage 4 and 4 in
       stage 7 in the same cycle.
     - medium
     - Each reading stage has its own selected copy, or the value rides down
       the lane with the beat.
     - ``test_metric.test_alternate_banks``
   * - The nearest-point search of stage 8 compared against three boundaries
       per candidate after the phase subtraction, about twice the stage rule.
     - medium
     - The phase is folded about 45 degrees once per cell in stage 7, so each
       candidate tries at most two points with one boundary.
     - ``make synth``
   * - Stage 5 (segment mux and a 16x20 product) and stage 1 (31 compares and
       a population count) sit slightly over the stage rule.
     - low
     - Left to the timing report of full-size synthesis.
     - ``make synth``
   * - The text gave ``sa`` a range of 4 to 12, but it cannot fall below 5.
     - low
     - Range corrected.
     - ``test_metric.test_metric_shift``
   * - The tracker text claimed stability up to a loop delay of 34 for
       ``ki >= kp + 6``, but that pair is unstable at 34.
     - low
     - The text states the admitted pairs at the actual loop delays of 30 and
       31 instead.
     - ``test_top_offset.test_offset_ramp`` at the largest gains
