Neath-CPR test plan
===================

Neath-CPR is verified against the bit-exact fixed-point model in
``dv/model/ncmodel``, which follows the specification. Every top-level test
drives both polarizations and the APB port of ``nc_top``, compares each output
beat, its epoch and the cycle in which it leaves with the model, and checks
the beat, slip and frequency registers after the stream. The metric, window
and unwrap units have testbenches of their own at 8 lanes. All tests run on
fixed seeds under ``make test``, the top-level tests at 128 lanes and, where
the run file says so, again at 8 lanes.

The tables below give each feature, use case, corner case and error case of
the specification and the interface, the tests that exercise it and the cover
points that show it happened. A test is named as module and function under
``dv/tests``. A cover point that names a coverpoint or a cross stands for all
of its bins.

Cover points
------------

The cover points are ``cover property`` statements and the bins of one
covergroup in ``dv/coverage/nc_cover.sv``. That module is bound into
``nc_top`` in the coverage build only, so no RTL file carries them and the
unit runs count none. It reads the units' signals by hierarchical name. Each point is sampled at the
rising clock edge, out of reset unless it is a reset point, and counts the
cycles in which its condition holds on either polarization. The covergroup
samples the settings of the bank of every beat as it leaves the datapath.

``make coverage`` merges the counts of all runs, prints every point with its
count and fails on any of these:

* a point that no run hit, unless ``dv/coverage/cover_waivers.csv`` waives it
  with a reason,
* a point named in this plan that the coverage data does not contain,
* a point in the coverage data that this plan does not name,
* a test named in this plan that no test module defines.

The coverage build is made at 8 lanes, so the cover points are counted at
8 lanes only.

Datapath
--------

.. list-table::
   :header-rows: 1
   :widths: 40 32 28

   * - item
     - tests
     - cover points
   * - 16-QAM stream with phase noise and ASE, random gaps, N = 5 then 15,
       bit-exact to the model (use case 1)
     - ``test_top_stream.test_qam16_channel``
     - ``cg_beat.x_format_metric.qam16_x_euclid``
   * - every format with every metric
     - ``test_top_config.test_full_rate_latency``,
       ``test_top_config.test_formats_with_gaps``,
       ``test_review.test_wild_configs``
     - ``cg_beat.x_format_metric``, ``cg_beat.cp_format``,
       ``cg_beat.cp_metric``
   * - window half-length N from 0 to 15
     - ``test_top_config.test_formats_with_gaps``,
       ``test_commit_small.test_epoch_wrap``, ``test_window.test_window_lengths``
     - ``cg_beat.cp_win_n``
   * - fixed latency at 100% valid for every format, metric and N, symbol and
       NCO FIFOs at their deepest
     - ``test_top_config.test_full_rate_latency``
     - ``c_sym_fifo_deepest``, ``c_nco_fifo_deepest``
   * - outputs that do not depend on where the valid gaps fall, window held
       across a gap longer than the pipeline
     - ``test_top_stream.test_gap_patterns``, ``test_window.test_held_beats``
     - ``c_window_after_gap``
   * - residual offset of plus and minus 200 MHz and a ramp tracked without
       slips (use case 4)
     - ``test_top_offset.test_offset_plus_200mhz``,
       ``test_top_offset.test_offset_minus_200mhz``,
       ``test_top_offset.test_offset_ramp``,
       ``test_top_offset.test_offset_zero``
     - ``c_freq_high_positive``, ``c_freq_high_negative``
   * - tracker running, held, off and cleared
     - ``test_commit.test_random_commits``, ``test_review.test_wild_configs``
     - ``cg_beat.cp_tracker``
   * - quarter-turn wrap of the phase decision between the last lane of a
       beat and lane 0 of the next, rising and falling
     - ``test_top_corner.test_quadrant_wrap_beat_boundary``,
       ``test_top_corner.test_phase_walk_beat_boundary``,
       ``test_unwrap.test_crossings``
     - ``c_wrap_up_at_lane0``, ``c_wrap_down_at_lane0``
   * - slip events counted per beat: none, one and several in one beat
     - ``test_top_corner.test_phase_jump_slip``,
       ``test_unwrap.test_slip_thresholds``
     - ``c_slip_none``, ``c_slip_one``, ``c_slip_several``

Corner cases
------------

.. list-table::
   :header-rows: 1
   :widths: 40 32 28

   * - item
     - tests
     - cover points
   * - zero symbol (\|y\| = 0), in single lanes and whole beats
     - ``test_top_corner.test_zero_saturated_ties``
     - ``c_input_zero``
   * - saturated inputs, including the corner (-256, -256)
     - ``test_top_corner.test_zero_saturated_ties``,
       ``test_review.test_wild_configs``, ``nc_cordic_formal`` (no input
       reaches the magnitude clamp)
     - ``c_input_saturated``, ``c_input_corner``
   * - derotated output saturated to -256 or 255
     - ``test_top_corner.test_zero_saturated_ties``
     - ``c_output_saturated``
   * - cell metric saturated at 4095
     - ``test_review.test_wild_configs``,
       ``test_metric.test_metric_saturation``
     - ``c_metric_ceiling``
   * - ties between test phases, decided for the lowest index
     - ``test_top_corner.test_zero_saturated_ties``, ``test_window.test_ties``
     - ``c_phase_tie``
   * - the arithmetic corners that the ports can reach: derotation at
       -256 times -2048, every slicer edge, slopes and breakpoints at their
       limits, window sums at N = 15, runs of slips in one direction, the
       tracker at its largest error and the wrap of ``F``, and every input
       symbol through the polar conversion
     - ``test_top_extremes`` (every test)
     - none, each test checks that its stimulus reaches its corner

Commits and epochs
------------------

.. list-table::
   :header-rows: 1
   :widths: 40 32 28

   * - item
     - tests
     - cover points
   * - live switch from Euclidean to pMAP and back with no epoch mixing
       (use case 2), target and immediate forms
     - ``test_commit.test_metric_switch``
     - ``c_commit_target``, ``c_commit_immediate``
   * - 16-QAM to 64-QAM and back under traffic (use case 3), both
       polarizations switching in one cycle
     - ``test_commit.test_format_switch``
     - ``c_switch_together``
   * - over 50 random commits under traffic with random gaps, bit-exact per
       epoch and without slips, a commit accepted in a cycle that takes a beat
     - ``test_commit.test_random_commits``,
       ``test_commit_small.test_random_commits_many``,
       ``test_commit.test_commit_at_entry``
     - ``c_commit_with_beat``
   * - immediate commit, switch beat taken from the polarization that is ahead
     - ``test_commit.test_commit_in_gap``,
       ``test_commit_edges.test_immediate_commit_y_ahead``
     - ``c_immediate_x_ahead``, ``c_immediate_y_ahead``
   * - commit whose switch beat falls in a valid gap
     - ``test_commit.test_commit_in_gap``
     - ``c_switch_in_gap``
   * - commit whose window straddles the beat boundary: the old epoch's last
       window would reach into the switch beat, and the switch beat's window
       back into the old epoch
     - ``test_commit.test_window_straddle``, ``test_window.test_epoch_boundary``
     - ``c_window_cut_old``, ``c_window_cut_new``
   * - switch beats of the two polarizations in different cycles, X first and
       Y first
     - ``test_commit.test_unequal_valids``, ``test_review.test_control_stress``
     - ``c_switch_x_first``, ``c_switch_y_first``
   * - epoch running through 255 back to 0
     - ``test_commit_small.test_epoch_wrap``
     - ``c_epoch_wrap``
   * - staging written while a commit is pending or draining, taken by the
       next commit only
     - ``test_commit.test_staging_while_pending``
     - ``c_staging_write_busy``

Refusals and bus errors
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 40 32 28

   * - item
     - tests
     - cover points
   * - commit refused as busy while pending
     - ``test_commit.test_refusals``
     - ``c_refuse_pending``
   * - commit refused as busy while the old bank drains, also while held
       beats keep it busy
     - ``test_commit.test_refusals``,
       ``test_commit_small.test_held_beats_after_switch``
     - ``c_refuse_draining``
   * - target commit refused as late (lead below 4, the current count, behind
       it, or more than 2^31 ahead)
     - ``test_commit.test_refusals``, ``test_registers.test_counters``
     - ``c_refuse_late``
   * - commit refused as both busy and late
     - ``test_commit.test_refusals``
     - ``c_refuse_busy_late``
   * - commit request in the cycle in which the later polarization takes its
       switch beat
     - ``test_commit_edges.test_commit_at_switch_beat``
     - ``c_refuse_at_switch``
   * - unmapped and misaligned addresses
     - ``test_registers.test_reset_values_and_access``
     - ``c_apb_unmapped``, ``c_apb_misaligned``
   * - write to a read-only register, also with all strobes low
     - ``test_registers.test_reset_values_and_access``
     - ``c_apb_read_only_write``
   * - read of a write-only register
     - ``test_registers.test_reset_values_and_access``
     - ``c_apb_write_only_read``
   * - byte strobes on staging, target, ERRORS, CTRL and COMMIT
     - ``test_registers.test_byte_strobes``
     - ``c_apb_partial_strobe``
   * - input valids that differ, MISMATCH flag and counter, each polarization
       ahead
     - ``test_commit.test_unequal_valids``, ``test_registers.test_counters``
     - ``c_valid_mismatch_x``, ``c_valid_mismatch_y``

Reset
-----

.. list-table::
   :header-rows: 1
   :widths: 40 32 28

   * - item
     - tests
     - cover points
   * - reset in mid-traffic
     - ``test_top_reset.test_reset_mid_traffic``,
       ``test_unwrap.test_reset_mid_stream``
     - ``c_reset_in_traffic``
   * - reset during a pending commit
     - ``test_top_reset.test_reset_in_commit_window``,
       ``test_review.test_control_stress``
     - ``c_reset_pending``
   * - APB transfer held through reset, which completes once after it
     - ``test_top_reset.test_reset_holds_ports``
     - ``c_reset_in_transfer``
   * - APB transfer set up in the first cycle after reset
     - ``test_top_reset.test_reset_mid_traffic``,
       ``test_registers.test_reset_and_apb``
     - ``c_apb_setup_after_reset``
   * - input beat in the first cycle after reset
     - ``test_top_reset.test_reset_mid_traffic``
     - ``c_beat_after_reset``
   * - reset from the simulator's random start state
     - ``test_top_start.test_start_state``
     - none, the run is set apart by its random start state in ``runs.ini``

Cover point conditions
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - cover point
     - condition
   * - ``cg_beat.cp_format``, ``cg_beat.cp_metric``,
       ``cg_beat.x_format_metric``
     - format, metric and their cross of the bank of a beat leaving the
       datapath
   * - ``cg_beat.cp_win_n``
     - N of that bank, one bin per value
   * - ``cg_beat.cp_tracker``
     - tracker of that bank running, held (enabled with hold set), off
       (enable clear) or cleared
   * - ``c_sym_fifo_deepest``, ``c_nco_fifo_deepest``
     - the symbol or NCO FIFO holds one entry less than its size, the most
       that full rate gives
   * - ``c_window_after_gap``
     - a beat enters the window while it holds earlier beats, after more than
       ``LATENCY`` cycles without one
   * - ``c_freq_high_positive``, ``c_freq_high_negative``
     - the tracker frequency ``F`` is at least 49,152 counts (90% of a
       200 MHz offset) positive or negative
   * - ``c_wrap_up_at_lane0``, ``c_wrap_down_at_lane0``
     - the quarter-turn increment of lane 0 is +1 or -1 against lane
       ``LANES - 1`` of the previous beat
   * - ``c_slip_none``, ``c_slip_one``, ``c_slip_several``
     - a beat leaves the unwrapper with 0, 1 or more slip events
   * - ``c_input_zero``, ``c_input_saturated``, ``c_input_corner``
     - a valid input beat has a lane at (0, 0), a lane with I or Q at -256 or
       255, or a lane at (-256, -256)
   * - ``c_output_saturated``
     - the rounded derotation of a valid beat lies outside -256 to 255 in a
       lane
   * - ``c_metric_ceiling``
     - a valid beat at the metric's output has a cell at 4095
   * - ``c_phase_tie``
     - two or more test phases share the smallest window sum of a lane of a
       valid beat
   * - ``c_commit_target``, ``c_commit_immediate``
     - a target or immediate commit request is accepted
   * - ``c_commit_with_beat``
     - a commit is accepted in a cycle in which a beat is sampled
   * - ``c_immediate_x_ahead``, ``c_immediate_y_ahead``
     - an immediate commit fixes its switch beat while X or Y has the larger
       beat count
   * - ``c_switch_in_gap``
     - a polarization has reached the switch beat index of a fixed commit in
       a cycle without a beat
   * - ``c_switch_together``, ``c_switch_x_first``, ``c_switch_y_first``
     - both polarizations take the switch beat in one cycle, or one takes it
       while the other has not
   * - ``c_window_cut_old``
     - a beat with N above 0 leaves the window and the next beat is the first
       of a new epoch
   * - ``c_window_cut_new``
     - the first beat of a new epoch, with N above 0, leaves the window while
       a beat of the old epoch is held before it
   * - ``c_epoch_wrap``
     - a commit completes with the active epoch at 255
   * - ``c_staging_write_busy``
     - a staging register is written while a commit is pending or draining
   * - ``c_refuse_pending``, ``c_refuse_draining``
     - a commit request while PENDING or DRAINING is set
   * - ``c_refuse_late``, ``c_refuse_busy_late``
     - a late target request while the block is free or busy
   * - ``c_refuse_at_switch``
     - a commit request in the cycle in which the commit completes
   * - ``c_apb_unmapped``, ``c_apb_misaligned``
     - an access phase to an unmapped address, or to one with
       ``i_paddr[1:0]`` not zero
   * - ``c_apb_read_only_write``, ``c_apb_write_only_read``
     - an access phase that writes a read-only or reads a write-only register
   * - ``c_apb_partial_strobe``
     - a write with some but not all strobes set
   * - ``c_valid_mismatch_x``, ``c_valid_mismatch_y``
     - only the X or only the Y input valid is high
   * - ``c_reset_in_traffic``
     - reset is first sampled at an edge that samples an input beat, while
       earlier beats are in flight
   * - ``c_reset_pending``, ``c_reset_in_transfer``
     - reset is first sampled while a commit is pending or ``i_psel`` is high
   * - ``c_apb_setup_after_reset``, ``c_beat_after_reset``
     - a setup phase or a valid input beat in the first cycle after reset

The SNR penalty targets are measured on the two models by ``make sweep`` and
the model tests, and the ordering and commit invariants are proved by
``make formal``. Neither is counted here.

2x2 MIMO equalizer
------------------

The equalizer is verified against the bit-exact model in
``dv/model/eqmodel``, which follows ``equalizer_specification.rst``. Every
top-level test drives the samples and the APB port of ``nc_eq_top``, compares
each output beat and the cycle in which it leaves with the model, and
compares register reads and captured taps with the model's values. The error
unit has a testbench of its own (``dv/tests/unit/eq_err``). All tests run on
fixed seeds under ``make test``, at 128 or 8 lanes as their ``runs.ini``
lists them.

The equalizer's cover points are ``cover property`` statements and the bins
of one covergroup in ``dv/coverage/nc_eq_cover.sv``, bound into
``nc_eq_top`` in the coverage build only. They are sampled and checked as
Neath-CPR's are, in the equalizer's run of ``make coverage``, and their
waivers are rows of ``dv/coverage/eq_cover_waivers.csv``. A point that names
a command, a commit or a flag counts the cycle in which the register or tap
unit acts on it.

Datapath
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 32 28

   * - item
     - tests
     - cover points
   * - 16-QAM through rotation, DGD, phase noise, a 200 MHz offset and ASE,
       CMA then DD, bit-exact to the model
     - ``test_eq_stream.test_qam16_channel``
     - ``cg_update.cp_mode``
   * - fixed latency and outputs that do not depend on where the gaps fall,
       gaps of one cycle and gaps longer than ``D_ADAPT``
     - ``test_eq_stream.test_random_gaps``,
       ``test_eq_stream.test_gap_patterns``,
       ``test_eq_paths.test_gap_lengths``,
       ``test_eq_modes.test_mode_changes_with_gaps``
     - ``c_gap_one``, ``c_gap_long``
   * - output saturation on each polarization, counted apart
     - ``test_eq_corner.test_saturated_and_zero_input``,
       ``test_eq_stream.test_saturation_per_polarization``,
       ``test_eq_paths.test_output_saturation_y_alone``,
       ``test_eq_registers.test_counters_under_traffic``
     - ``c_output_saturated_x``, ``c_output_saturated_y``
   * - every tap at -512-512j and every sample at -256-256j, where each
       product is at its largest and every output clamps at +255
     - ``test_eq_edges.test_product_corner``
     - ``c_output_saturated_x``, ``c_output_saturated_y``
   * - the arithmetic corners that the ports can reach: the gradient of
       errors and samples at their most negative, tap accumulators on both
       clamps, leak and step rounding, the error terms of every mode at the
       edges of the grid, the error power and input power at their largest,
       the frequency estimate's fourth power and the edges of its word, ties
       of the carrier search, and the output rounding next to its clamps
     - ``test_eq_extremes`` (every test)
     - none, each test checks that its stimulus reaches its corner

Adaptation
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 32 28

   * - item
     - tests
     - cover points
   * - CMA, RDE and DD in every format, mode and step size changed together
       under traffic
     - ``test_eq_paths.test_modes_and_formats``,
       ``test_eq_modes.test_mode_changes_full_rate``,
       ``test_eq_modes.test_mode_changes_with_gaps``,
       ``test_eq_corner.test_dd_formats``,
       ``test_eq_err.test_every_mode_and_format``
     - ``cg_update.cp_format``, ``cg_update.x_mode_format``
   * - beats of two banks in alternate cycles that differ in every field the
       error stages and the frequency estimate read, with ``ZSH`` and
       ``ERRSH`` of 0 and error shifts whose rounding constant lies in the
       upper half of the sum
     - ``test_eq_err.test_alternate_banks``
     - none, the error unit's testbench binds no cover points
   * - carrier search window ``N`` = 0 and 7 in DD
     - ``test_eq_corner.test_dd_formats``,
       ``test_eq_err.test_random_settings_and_gaps``
     - ``c_dd_car_n_zero``, ``c_dd_car_n_seven``
   * - leak and freeze
     - ``test_eq_los.test_zero_input_with_leak``,
       ``test_eq_taps.test_full_scale_taps``,
       ``test_eq_stream.test_gap_patterns``
     - ``c_update_leak``, ``c_update_frozen``
   * - accumulator saturation, and an orthogonal restart of saturated taps
     - ``test_eq_corner.test_tap_saturation``
     - ``c_acc_saturated``
   * - frequency estimate written on each polarization, held, and written
       in the cycle in which an update writes it
     - ``test_eq_modes.test_frequency_hold_and_write``,
       ``test_eq_registers.test_frequency_strobes``,
       ``test_eq_err.test_write_meets_update``,
       ``test_eq_err.test_frequency_ramp``
     - ``c_freq_write_x``, ``c_freq_write_y``, ``c_freq_held``,
       ``c_freq_write_meets_update``
   * - a commit that lowers ``FAVG`` from 15 to 4, and one that raises it
       from 4 to 15, under traffic, with ``F`` read every other cycle
     - ``test_eq_edges.test_mean_after_favg_drop``,
       ``test_eq_edges.test_mean_after_favg_raise``
     - none, each test checks that its averaging register reaches its case
   * - loss of signal entered and left on each polarization alone and on
       both, updates suspended and the taps kept
     - ``test_eq_paths.test_loss_of_signal_each_polarization``,
       ``test_eq_los.test_zero_input_with_leak``,
       ``test_eq_los.test_one_polarization_lost``
     - ``c_los_x_enter``, ``c_los_x_leave``, ``c_los_y_enter``,
       ``c_los_y_leave``, ``c_los_both``

Tap commands
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 32 28

   * - item
     - tests
     - cover points
   * - load, capture, centre and orthogonal restart under traffic, with the
       snapshot checked after each
     - ``test_eq_taps.test_tap_commands_under_traffic``
     - ``c_cmd_load``, ``c_cmd_capture``, ``c_cmd_centre``, ``c_cmd_ortho``
   * - each command in the cycle in which an update lands
     - ``test_eq_taps.test_command_meets_update``
     - ``c_load_meets_update``, ``c_capture_meets_update``,
       ``c_centre_meets_update``, ``c_ortho_meets_update``
   * - updates discarded after a load, centre or orthogonal restart, on every
       cycle offset around a burst, and a command inside the window
     - ``test_eq_corner.test_command_offsets``,
       ``test_eq_meets.test_command_in_discard_window``,
       ``test_eq_taps.test_command_meets_update``
     - ``c_update_discarded``, ``c_replace_in_window``,
       ``c_capture_in_window``
   * - a command and a commit as close as two transfers allow, in either
       order
     - ``test_eq_meets.test_command_beside_commit``
     - ``c_commit_after_cmd``, ``c_cmd_after_commit``

Commits and registers
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 32 28

   * - item
     - tests
     - cover points
   * - commit refused inside the hold, also in its last cycle, and the first
       commit accepted after it
     - ``test_eq_registers.test_commit_hold``,
       ``test_eq_meets.test_refusal_then_first_accepted``,
       ``test_eq_corner.test_refusals_under_traffic``
     - ``c_commit_refused``, ``c_commit_refused_last``,
       ``c_commit_after_hold``
   * - the bank that each beat uses and the cycle from which a committed
       or staged value acts, in commits that change every field under
       full-rate and gapped traffic with staging writes two cycles before
       and after them, commits refused at ``COMMIT_HOLD - 1`` and accepted
       at ``COMMIT_HOLD`` with the idle bank rewritten at once, back-to-back
       commits that toggle the mode, the grid step and the error shift, and
       switches on a beat and in gaps of every placement
     - ``test_eq_banks`` (every test)
     - none, each test replays the model with the beats next to each switch
       on the other bank, whole and field by field, and requires that the
       ports show the difference
   * - unmapped and misaligned addresses, writes to read-only registers and
       reserved codes
     - ``test_eq_registers.test_access_types``,
       ``test_eq_corner.test_refusals_under_traffic``
     - ``c_apb_unmapped``, ``c_apb_read_only_write``,
       ``c_apb_reserved_code``
   * - a counter clear in the cycle in which a beat or a saturation is
       counted, and a write of 1 to ERRORS in the cycle in which its flag is
       set
     - ``test_eq_meets.test_clear_meets_count``,
       ``test_eq_meets.test_clear_meets_saturation``
     - ``c_clear_with_beat``, ``c_clear_with_saturation``,
       ``c_errors_write_with_flag``

Reset
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 32 28

   * - item
     - tests
     - cover points
   * - reset in mid-traffic, with a transfer and a beat in the first cycle
       after it
     - ``test_eq_reset.test_reset_mid_traffic``,
       ``test_eq_reset.test_beat_in_first_cycle``,
       ``test_eq_err.test_reset_mid_traffic``
     - ``c_reset_in_traffic``, ``c_apb_setup_after_reset``,
       ``c_beat_after_reset``
   * - resets of one cycle in mid-traffic while most outputs clamp
     - ``test_eq_edges.test_short_reset_under_clamping``
     - ``c_reset_in_traffic``
   * - reset from the simulator's random start state
     - ``test_eq_reset.test_start_state``
     - none, the run is set apart by its random start state in ``runs.ini``

Equalizer cover point conditions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``TAP_WRITE``, ``D_ADAPT``, ``FREQ_WRITE`` and ``COMMIT_HOLD`` are the
specification's. An update is formed when a beat reaches the tap unit with
its bank's ``FREEZE`` clear and without loss of signal.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - cover point
     - condition
   * - ``cg_update.cp_mode``, ``cg_update.cp_format``,
       ``cg_update.x_mode_format``
     - mode, format and their cross of the bank of a formed update
   * - ``c_update_leak``, ``c_update_frozen``
     - an update is formed with ``LEAK`` above 0, or a beat reaches the tap
       unit with ``FREEZE`` set
   * - ``c_update_discarded``
     - an update reaches its landing cycle inside the discard window of a
       command
   * - ``c_acc_saturated``
     - an applied update clamps an accumulator
   * - ``c_dd_car_n_zero``, ``c_dd_car_n_seven``
     - an update is formed in DD with ``CAR_N`` at 0 or 7
   * - ``c_cmd_load``, ``c_cmd_capture``, ``c_cmd_centre``, ``c_cmd_ortho``
     - the command acts, in the cycle after its access
   * - ``c_load_meets_update``, ``c_capture_meets_update``,
       ``c_centre_meets_update``, ``c_ortho_meets_update``
     - the command acts in the cycle in which an update outside any discard
       window lands
   * - ``c_replace_in_window``, ``c_capture_in_window``
     - a load, centre or orthogonal restart, or a capture, acts inside the
       discard window of an earlier command
   * - ``c_commit_after_cmd``, ``c_cmd_after_commit``
     - a commit is accepted in the cycle after a command acts, or a command
       acts three cycles after an accepted commit. Two transfers are at
       least two cycles apart, so a command cannot act in the access cycle
       of a commit.
   * - ``c_commit_refused``, ``c_commit_refused_last``
     - a commit request while STATUS.HOLDING is set, or in the last cycle in
       which it is set (``W + COMMIT_HOLD - 1``)
   * - ``c_commit_after_hold``
     - a commit is accepted in the first cycle after STATUS.HOLDING falls
   * - ``c_freq_write_x``, ``c_freq_write_y``
     - a FREQ_X or FREQ_Y write sets ``F``
   * - ``c_freq_write_meets_update``
     - a FREQ write sets ``F`` in cycle ``e + FREQ_WRITE`` of a beat whose
       bank has ``FHOLD`` clear
   * - ``c_freq_held``
     - a beat enters with ``FHOLD`` set in its bank
   * - ``c_los_x_enter``, ``c_los_x_leave``, ``c_los_y_enter``,
       ``c_los_y_leave``
     - STATUS.LOS_X or LOS_Y rises or falls while the other bit is clear
   * - ``c_los_both``
     - STATUS.LOS_X and LOS_Y are both set
   * - ``c_output_saturated_x``, ``c_output_saturated_y``
     - an output beat has a clamped symbol on X or on Y
   * - ``c_gap_one``, ``c_gap_long``
     - a beat enters after exactly one cycle without a beat, or after more
       than ``D_ADAPT`` such cycles, with an earlier beat since reset
   * - ``c_clear_with_beat``
     - a CTRL.CLEAR write whose access cycle samples an input beat
   * - ``c_clear_with_saturation``
     - a CTRL.CLEAR write in the cycle in which SAT_COUNT_X, SAT_COUNT_Y or
       ACC_SAT_COUNT counts an event
   * - ``c_errors_write_with_flag``
     - a write of 1 to ERRORS.ACC_SAT or OUT_SAT in the cycle in which that
       flag is set by an event
   * - ``c_apb_unmapped``, ``c_apb_read_only_write``, ``c_apb_reserved_code``
     - an access phase to an unmapped or misaligned address, a write to a
       read-only register, or a write of MODE = 3 or of a TAP_CMD code from
       5 to 7
   * - ``c_reset_in_traffic``
     - reset is first sampled while a beat that entered in the last
       ``TAP_WRITE`` cycles is in flight
   * - ``c_apb_setup_after_reset``, ``c_beat_after_reset``
     - a setup phase or a valid input beat in the first cycle after reset
