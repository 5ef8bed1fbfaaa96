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

Equalizer
---------

The plan of the equalizer was reviewed before design work by a reviewer who had
only the requirements and the plan. Its specification was then reviewed before
its RTL by a reviewer who had only the requirements, the specification, the
interface and the package, and who worked the frequency estimator through a
fixed-point model of its rules against a floating-point one. Both sets of
findings are below, with the fix now in the design and the test or run that
covers each. Equalizer tests are under ``dv/tests/eq_top`` and
``dv/tests/unit/eq_err``.

Findings on the plan
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - failing case
     - severity
     - fix
     - covered by
   * - With the leak on and zero input with valid high, every tap decays to
       zero in about 26,000 cycles at a leak shift of 12. When the signal
       returns, the CMA and RDE errors are exactly zero and the taps never
       restart.
     - high
     - A beat whose adaptation lanes' input power is below ``LOS_THR`` makes
       no update and no leak, and STATUS shows loss of signal per
       polarization.
     - ``test_eq_los``, and the re-convergence target of ``make eq-targets``
   * - The DD carrier search cannot follow a 200 MHz offset at 64- and
       256-QAM: the phase ramp across a 15-lane window moves a point by more
       than a grid step, and 16 test phases leave 7% wrong decisions at
       256-QAM with no offset.
     - high
     - The search lanes are derotated by their distance from the centre lane
       times a blind frequency estimate ``F``, which is readable, holdable and
       writable, and the search takes 32 test phases.
     - ``test_eq_stream`` with a 200 MHz offset, ``test_eq_err``, and the
       offset target of ``make eq-targets``
   * - A commit from CMA to DD with one staging and one active copy gives a
       CMA error the DD step size for up to 27 updates.
     - medium
     - Two banks and a bank tag carried by every beat to its update. The old
       bank is held until the update of the last old beat, and a commit
       inside that interval is refused.
     - ``test_eq_modes``, ``test_eq_corner.test_refusals_under_traffic``,
       ``test_eq_registers.test_commit_hold``
   * - The update loop with leak, saturation, variable shifts and the command
       select is about 2.3 ns at the slow corner.
     - medium
     - The rounded gradient term is formed a cycle earlier and the leak acts
       on the accumulator as it stood one update earlier.
     - ``make synth`` slack of ``nc_eq_taps`` (0 ps), ``test_eq_los`` and
       ``test_eq_taps.test_full_scale_taps`` with the leak on
   * - A centre command at cycle ``T`` reaches the filter two cycles later, so
       beats of ``T`` and ``T+1`` read the old taps and their updates land on
       the new ones.
     - low
     - Every update of a beat that read the old taps is discarded, and the
       specification states the window.
     - ``test_eq_corner.test_command_offsets``, ``test_eq_taps``
   * - An ``h_xy`` component saturated at -2^23 negates to itself, so the
       orthogonal restart gives ``h_yx`` the wrong sign.
     - low
     - Accumulators saturate to a range symmetric about zero.
     - ``test_eq_corner.test_tap_saturation``

Findings on the specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - failing case
     - severity
     - fix
     - covered by
   * - The frequency average ``acc + ((sum - acc) >> FAVG)`` cannot rise by
       less than ``2^FAVG``. At 16-QAM, ``G = 48`` and ``FAVG = 12`` the mean
       error of ``F`` was about -10,000 counts against +86 in floating point,
       enough to make every DD decision random.
     - high
     - The register holds ``2^FAVG`` times the mean,
       ``acc - (acc >> FAVG) + sum``, in 42 bits, and ``F`` is the angle of
       ``acc >> FAVG``.
     - ``test_eq_err.test_random_settings_and_gaps`` (``FAVG`` 0 to 15),
       ``test_eqmodel``
   * - The fixed shifts of the fourth power leave no dynamic range: QPSK at
       ``G = 48`` gives ``z4 = 0`` on every lane, and ``F`` stays 0 for a true
       853.
     - high
     - The first shift is a setting (``ZSH``, default 5 for 16-QAM at the
       nominal scale) and ``z1`` saturates to 13 bits.
     - ``test_eq_err.test_frequency_ramp`` (16- and 64-QAM),
       ``test_eq_err.test_random_settings_and_gaps`` (``ZSH`` 3, 5 and
       random), the QPSK ramp of ``test_eqmodel``, and the offset target of
       ``make eq-targets``
   * - ``y[k] = y[k-1] = (-256, -256)`` gives ``z = 131,072``, one bit above
       an 18-bit product.
     - low
     - The product is 19 bits.
     - ``test_eq_corner.test_saturated_and_zero_input``
   * - A beat in the cycle after the reset edge reads tap copies loaded
       before the reset.
     - low
     - The first cycle after reset is the one after the last edge with reset
       low, and the tap register resets to the centre spike.
     - ``test_eq_reset.test_beat_in_first_cycle``
   * - It was not stated whether ``FHOLD`` also holds the averaging register.
     - low
     - Both are held.
     - ``test_eq_modes.test_frequency_hold_and_write``, ``test_eq_err``
   * - A counter clear or a write of 1 to ERRORS that meets an event in the
       same cycle had no stated outcome.
     - low
     - A clear wins for counters and monitors, and an event wins for sticky
       flags. The interface names the cycle in which each counter and flag
       takes its event.
     - ``test_eq_meets.test_clear_meets_count`` and
       ``test_eq_meets.test_clear_meets_saturation``, a cycle before, at and
       after the event
   * - Reserved codes with their byte strobe low, and FREQ writes with one
       strobe low, had no stated outcome.
     - low
     - A reserved value is refused only where its byte is written. The bytes
       of ``F`` that are not written keep the value of the access cycle.
     - ``test_eq_registers.test_strobes`` (reserved codes),
       ``test_eq_registers.test_frequency_strobes``

Findings on the error unit's pipeline
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The error unit missed 480 MHz at full size, so it was given more stages, and
every cycle offset that follows from its latency moved. The changed
specification was reviewed before the RTL by one reviewer who had only the
requirements, the specification and the interface. Two findings were not
taken, because the full-size synthesis of the unit showed the opposite.

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - failing case
     - severity
     - fix
     - covered by
   * - The stage table ended at CORDIC iteration 13 in cycle ``e + 46``, the
       cycle of ``F``. Iteration 14 moves the angle by one count, so
       ``m = (2^24, 12345678)`` gives 6616 after 16 iterations and 6617
       after 14.
     - high
     - Both values of ``z`` after iteration 14 are formed in ``e + 45`` and
       the sign of ``y`` after iteration 13 picks one in ``e + 46``. The
       table lists every iteration.
     - ``test_eq_err.test_frequency_ramp`` and
       ``test_eq_err.test_random_settings_and_gaps``, bit-exact ``F``
   * - ``F`` is written at ``e + 46`` under the beat's ``FHOLD``, after the
       bank is free at ``e + 40``. A commit accepted 40 cycles after one that
       set ``FHOLD`` rewrites that bank, and the old beats' writes then
       follow the new bank.
     - medium
     - ``FAVG`` and ``FHOLD`` are taken once, at ``e + 16``, and the decision
       to write ``F`` travels with the beat down the CORDIC pipeline.
     - ``test_eq_err.test_random_settings_and_gaps`` (a random ``FHOLD`` in
       each bank, tagged per beat)
   * - ``STATUS.HOLDING`` fell 40 cycles after a commit that set ``FHOLD``,
       and a software write of ``F`` made at once was overwritten by the last
       beats of the old bank in the next two cycles.
     - medium
     - ``COMMIT_HOLD`` is the larger of ``TAP_WRITE`` and ``FREQ_WRITE``
       (46).
     - ``test_eq_modes.test_frequency_hold_and_write``,
       ``test_eq_meets.test_refusal_then_first_accepted``,
       ``test_eq_registers.test_commit_hold``, and the ``nc_eq_csr`` proof
   * - The CORDIC iterations were split into two cycles for a 30-bit add that
       should fit one, while the 42-bit averaging loop, which cannot be
       split, was left in one.
     - medium
     - Not taken for the split: the one-cycle iteration was the worst path of
       the full-size build (-305 ps, 31 cells deep). The averaging loop
       missed only from its ``FAVG`` and ``FHOLD`` fields, which are now
       registered a cycle ahead.
     - ``make synth`` of ``nc_eq_err`` at 128 lanes
   * - The sum of ``z4`` over 29 lanes sits in one stage, while the lighter
       16-lane power sum takes two.
     - medium
     - Taken once the full-size build missed the clock by 110 ps in this
       stage. The low and high halves of ``z4`` are summed apart and the
       averaging register adds both sums, which keeps every value and the
       latency. The unit then met with 107 ps to spare.
     - ``make synth`` of ``nc_eq_err`` at 128 lanes
   * - The gradient's window was said to be read 32 cycles after it is
       written, a figure of the old latency that would pair a beat's error
       with the inputs of a later beat.
     - low
     - The window is written in ``e + 1`` and read in ``e + 33``, from a
       delay line of 64 words.
     - every bit-exact top-level test, for example
       ``test_eq_stream`` and ``test_eq_paths.test_gap_lengths``
   * - The interface advised reading counters four cycles after the traffic
       stops, but a read sees an accumulator saturation only from ``e + 42``.
     - low
     - The interface names the cycle that counts an accumulator saturation,
       ``e + TAP_WRITE + 1``.
     - ``test_eq_meets.test_clear_meets_saturation``
   * - Argmin levels 4 and 5 in one stage are about 1.9 ns as two cascaded
       levels.
     - low
     - The four remaining sums are compared in all six pairs at once, lowest
       index among the least sums.
     - ``test_eq_err.test_every_mode_and_format``, and ``make synth`` of
       ``nc_eq_err``

Findings on the frequency estimate's mean
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A commit that lowered ``FAVG`` left the averaging register wider than the
CORDIC's 28 bits, and the mean wrapped. The rule of the mean was changed so
that the CORDIC takes the register shifted together into its 28 bits. The
changed section was reviewed by one reviewer who had only the requirements and
the specification, and the RTL follows the reviewed rule. The reviewer also
recomputed the 42-bit register, the CORDIC's words and the filter, frequency,
gradient and error power products at the corners of their operands, and found
them sound.

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - failing case
     - severity
     - fix
     - covered by
   * - With ``t`` never below ``FAVG``, a register built at ``FAVG`` 4 and
       read at 15 gives ``m = (1, -1)`` and ``F`` = -8510, about 2 GHz off,
       and the CORDIC is up to 9 counts off at ``FAVG`` 8 in steady state.
     - medium
     - ``t`` is the least shift that brings both components of ``acc`` into
       28 bits, whatever ``FAVG`` is, since the angle of ``acc`` is the angle
       of the running mean.
     - ``test_eq_edges.test_mean_after_favg_raise``,
       ``test_eqmodel.test_frequency_mean_nominal``
   * - "Into 28 bits" did not say signed, and a magnitude reading lets the
       CORDIC's 30-bit words overflow.
     - low
     - The range is given as -2^27 .. 2^27 - 1.
     - ``test_eqmodel.test_mean_shift_limits``
   * - The rule did not say which beat's ``FAVG`` sets ``t`` where a commit
       falls between two updates.
     - low
     - Gone with the first fix, because ``t`` depends on ``acc`` alone.
     - ``test_eq_edges.test_mean_after_favg_drop``
   * - The rule was given twice, in words and as ``m = acc >> t``.
     - low
     - Given once, as ``m = acc >> t`` with its definition of ``t``.
     - the specification, "Frequency estimate"

Findings on the error unit's bank reads
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The 8-lane layout of the error unit missed setup on a path from a bank input
through its hold buffers and the square of the grid step. The bank reads of
the error stages were therefore moved so that every input port of the unit
reaches its registers through a select at most. The changed section was
reviewed before the RTL by one reviewer who had only the requirements and the
specification. The reviewer worked commits between beats, a refused commit, a
commit in a gap and the first beat after reset through the new read cycles,
and found them all inside the bank's window and the latency unchanged.

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - failing case
     - severity
     - fix
     - covered by
   * - A copy selected two or more cycles before its last use and held in one
       register is overwritten by the next beat. With ``ZSH`` changed from 5
       to 3 between two back-to-back beats, the first would be shifted by 3
       after adding 16.
     - medium
     - Every selected field, and every value formed from it, moves down the
       pipeline with its beat up to its last use, and the specification says
       so.
     - ``test_eq_err.test_alternate_banks``,
       ``test_eq_err.test_random_settings_and_gaps``
   * - The mode was said to be registered in ``e + 29``, too late for the
       choice of ``p - R2`` or ``p - q_r * G^2`` in that cycle.
     - medium
     - That choice has its own copy of ``MODE``, selected in ``e + 28``. A
       table gives the select cycle and first use of each field.
     - ``test_eq_err.test_every_mode_and_format``,
       ``test_eq_err.test_alternate_banks``
   * - "The other inputs" took in ``dd``, which enters ``e_raw`` unregistered
       from the search.
     - medium
     - The rule covers the unit's input ports, which the specification lists.
       ``dd`` is an internal path of the unit.
     - the specification, "Error unit pipeline"
   * - It was unclear whether the search, which forms products of ``G`` from
       the bank, falls under the rule.
     - medium
     - The search is a layout partition of its own outside the rule and keeps
       its reads one cycle ahead of use.
     - the specification, "Error unit pipeline"
   * - The list of registered nets still gave the error stages' fields as
       read one cycle ahead, the thresholds had no cycle, and "product, shift
       or choice" left out subtractions and compares.
     - low
     - The fields left the list and are given once, in the table, with the
       thresholds in ``e + 27``, and the rule names any logic.
     - the specification, "Error unit pipeline"
   * - The new text did not say which bank an early read selects, so a read
       of the active bank would give a beat of ``W`` the new ``ZSH``.
     - low
     - The beat's tag, which enters with it in ``e + 8``, selects the bank of
       every read.
     - ``test_eq_err.test_alternate_banks``
   * - If the EPM clear acted at the end of its access cycle, it would be
       decoded from the register port into the monitor.
     - low
     - None needed. It is decoded in the register unit and enters the monitor
       of the error unit through its clear select, which the rule allows, at
       the end of its access cycle as before.
     - ``test_eq_meets.test_clear_meets_count``
   * - A rounding constant formed as ``1 << (s - 1)`` gives ``1 << 15`` for a
       shift of 0, and no test used ``ZSH = 0``.
     - low
     - Both constants are zero for a shift of 0, and a test runs ``ZSH`` and
       ``ERRSH`` of 0 in every mode.
     - ``test_eq_err.test_alternate_banks``
   * - A reset of the register port alone would reload the banks under beats
       in flight.
     - not a fault
     - The block has one reset, and it clears the valid bits of the pipeline,
       so a beat in flight across it never leaves.
     - ``test_eq_err.test_reset_mid_traffic``, ``test_eq_reset``

CD compensator
--------------

The plan of the CD compensator was reviewed before design work by a reviewer
who had only the requirements and the plan, and who worked ordinary operation,
limits, errors and mode changes through small floating-point and bit-true
calculations. Its specification, as the arithmetic, timing and register rules
and the package ``nc_cd_pkg``, was then reviewed before its RTL by a reviewer
who had only the requirements and that specification, and who implemented the
flow graph in floating point and in the stated fixed point. Compensator tests
are under ``dv/tests/cd_top`` and ``dv/tests/unit/cd_fft``.

The reviewers' calculations support these figures. The band-limited impulse
response of 2,400 ps/nm spans 160 to 174 samples (roll-off 0.1 to 0.2), within
the overlap of 257. The flow graph with ``cd_twiddle_exp`` equals the DFT to
within 4e-14 at 512 and 32 points, with 1,208 non-trivial multiplies per
transform at 512 points in five columns. No twiddle lies within 0.003 of a
rounding tie. Random input at an rms of 64 counts leaves the forward bins with
a peak of 4.4 sigma below full scale and an implementation SNR of about 46 dB
at the output, against the 25.4 dB at which the penalty at 16-QAM and BER 1e-2
would reach 0.3 dB. A frame that enters in cycle ``W`` reads its bank in
``W + CD_HOLD``, so a load at the end of that cycle or later is safe.

Findings on the plan
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - failing case
     - severity
     - fix
     - covered by
   * - The 8-lane block cannot be laid out whole. A 32-point transform is
       about 80,000 cells, the 64 complex multiplies of ``nc_cd_coef`` about
       190,000, and the block about 0.5 million.
     - medium
     - The estimate was high. The 8-lane block is 220,621 cells after
       synthesis, so it is laid out whole at 8 lanes from the same
       configuration and SDC as the other blocks, and the README says so.
     - ``make pnr`` (``nc_cd_top``) and ``make equiv-nc_cd_top``
   * - The latency table counts too few twiddle columns, and a bank select in
       the multiply's first stage would put that stage over 1.5 ns.
     - low
     - The flow graph has five multiplying columns at 512 points (19 cycles
       per transform, 43 in all), and the frame's tag selects the coefficient
       into a local register a stage before the multiply.
     - latency in ``test_cd_gaps.test_latency_full_rate``, and ``make synth``
       of ``nc_cd_fft`` and ``nc_cd_coef``
   * - The pure delay is not transparent in fixed point, and a symmetric
       output range would count every input of -256 as a saturation.
     - low
     - The reset bank is specified as a nominal delay, tests compare with the
       twin and check order and count with impulse markers, and the output
       saturates to the full 9-bit range.
     - ``test_cd_corner.test_minimum_samples``,
       ``test_cd_commit.test_random_commits``

Findings on the specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - failing case
     - severity
     - fix
     - covered by
   * - Halving was said never to saturate, but a difference of 8191 and -8192,
       or a negated sum of -16384, halves to 8192. In a 32-point inverse with
       8191 and -8192 at bins 0 and 16 the value would wrap, the output would
       come out as -2048 for +2048, and no event would be raised.
     - high
     - A halving column saturates after its rounding, and the clamp counts as
       a transform saturation.
     - ``test_cd_fft`` (full-scale frames), ``test_cd_corner.test_full_scale``
   * - A constant input of 32 counts or more, or a tone of that amplitude,
       saturates the forward transform at 512 points, so a constant -256 under
       the reset bank comes out as -16.
     - medium
     - The specification states the usable input (noise-like signals, DC and
       strong tones removed upstream) and that the pure delay holds within it.
       The -256 test uses isolated samples of -256 in random traffic.
     - ``test_cd_corner.test_full_scale``,
       ``test_cd_corner.test_minimum_samples``
   * - No nominal input level was given, and 16-QAM with a roll-off of 0.1 at an
       rms of 64 counts saturated the forward transform in 2 of 80 frames.
     - medium
     - The transform input is the sample times 8 rather than 16, and the output
       is rounded by 3 bits, which gives 6 dB more headroom at a cost of about
       0.6 dB of implementation SNR.
     - ``make cd-sweep``, ``test_cd_stream.test_qam16_dispersion``
   * - The access cycle did not include PREADY, so a commit whose access phase
       fell in the wait state after reset would act twice and report an error
       for the commit that took effect.
     - medium
     - The access cycle is the cycle with PSEL, PENABLE and PREADY high, and a
       transfer acts once, there.
     - ``test_cd_reset.test_setup_in_reset``,
       ``test_cd_corner.test_commit_edges``
   * - The write rule of ERRORS was stated twice, differently, for a write with
       only the strobe of byte 1 high.
     - medium
     - ERRORS follows the byte-lane rule alone, and the rule for a low strobe
       of byte 0 applies to CTRL and COMMIT only.
     - ``test_cd_registers.test_strobes``
   * - A clear in the cycle in which a beat enters left BEAT_COUNT undefined,
       and the error table said a refused commit has no effect.
     - low
     - A clear loses every increment and flag due at the end of its access
       cycle, and the error table lists what a refused commit records.
     - ``test_cd_registers.test_clear_meets_events``
