module nc_cover
  import nc_pkg::*;
  import nc_csr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // apb4
    input logic              i_psel,
    input logic              i_penable,
    input logic              i_pwrite,
    input logic [ADDR_W-1:0] i_paddr,
    input logic [STRB_W-1:0] i_pstrb,

    // datapath, as nc_top sees it
    input logic     [POLS-1:0]                            i_valid,
    input logic     [POLS-1:0][     LANES-1:0][SYM_W-1:0] i_sym_i,
    input logic     [POLS-1:0][     LANES-1:0][SYM_W-1:0] i_sym_q,
    input nc_bank_t [     1:0]                            i_bank,
    input nc_tag_t  [POLS-1:0]                            i_done_tag,
    input logic     [POLS-1:0]                            i_slip_valid,
    input logic     [POLS-1:0][SLIP_CNT_W-1:0]            i_slip_count,
    input logic     [POLS-1:0][     NCO_W-1:0]            i_freq
);

  localparam int POL_X = 0;
  localparam int POL_Y = 1;
  localparam int CENTRE = HOLD_BEATS;
  localparam int HELD_BEATS = 2 * HOLD_BEATS;
  localparam logic signed [SYM_W-1:0] SYM_MAX = (1 << (SYM_W - 1)) - 1;
  localparam logic signed [SYM_W-1:0] SYM_MIN = -(1 << (SYM_W - 1));
  localparam logic [METRIC_W-1:0] METRIC_MAX = '1;
  localparam int ROUND_W = SYM_W + TRIG_W + 1 - TRIG_FRAC;
  localparam int GAP_W = 8;

  // 90% of the 54,613 counts of F that a 200 MHz offset gives at 61.44 GBd
  localparam int FREQ_NEAR_LIMIT = 49152;

  // The sums reach the argmin four registers ahead of the window output, and the
  // rotator rounds three registers ahead of the nc_out output. Both stage numbers
  // follow the units' stage maps and move with them.
  localparam int SUM_STAGE = LAT_WINDOW_CORE - 5;
  localparam int ROUND_STAGE = LAT_OUT - 3;

  // the fifos are deepest at full rate, one entry short of their size
  localparam int SYM_FIFO_DEEPEST = LAT_POLAR + LAT_FOT + LAT_METRIC + LAT_WINDOW + LAT_UNWRAP;
  localparam int NCO_FIFO_DEEPEST = LAT_METRIC + LAT_WINDOW;

  logic rst_n_r;

  always_ff @(posedge i_clk) begin
    rst_n_r <= i_rst_n;
  end

  // commit sequencer and register block
  logic                              commit_req;
  logic                              commit_immediate;
  logic                              accept;
  logic                              pending;
  logic                              draining;
  logic                              refuse_late;
  logic                              fixed;
  logic                              fix_now;
  logic                              complete;
  logic    [ BEAT_W-1:0]             count_diff;
  logic    [ BEAT_W-1:0]             switch_beat;
  logic    [   POLS-1:0]             hit;
  logic    [   POLS-1:0]             switched;
  logic    [   POLS-1:0][BEAT_W-1:0] beat_count;
  logic    [EPOCH_W-1:0]             active_epoch;
  logic                              in_flight;
  logic                              apb_access;
  logic                              apb_write;
  nc_reg_e                           apb_reg;

  assign commit_req = u_csr.u_commit.i_commit_req;
  assign commit_immediate = u_csr.u_commit.i_commit_immediate;
  assign accept = u_csr.u_commit.accept;
  assign pending = u_csr.u_commit.pending_r;
  assign draining = u_csr.u_commit.draining;
  assign refuse_late = u_csr.u_commit.o_refuse_late;
  assign fixed = u_csr.u_commit.fixed_r;
  assign fix_now = u_csr.u_commit.fix_now;
  assign complete = u_csr.u_commit.complete;
  assign count_diff = u_csr.u_commit.count_diff_r;
  assign switch_beat = u_csr.u_commit.switch_beat_r;
  assign hit = u_csr.u_commit.hit;
  assign switched = u_csr.u_commit.switched_r;
  assign beat_count = u_csr.u_commit.beat_count_r;
  assign active_epoch = u_csr.u_commit.active_epoch_r;
  assign in_flight = u_csr.u_commit.inflight_r != '0;
  assign apb_access = u_csr.u_apb_regs.access;
  assign apb_write = u_csr.u_apb_regs.write_access;
  assign apb_reg = u_csr.u_apb_regs.sel_r.id;

  // datapath probes per polarization
  logic [POLS-1:0] switch_in_gap;
  logic [POLS-1:0] zero_input;
  logic [POLS-1:0] saturated_input;
  logic [POLS-1:0] corner_input;
  logic [POLS-1:0] metric_ceiling;
  logic [POLS-1:0] window_cut_old;
  logic [POLS-1:0] window_cut_new;
  logic [POLS-1:0] window_after_gap;
  logic [POLS-1:0] phase_tie;
  logic [POLS-1:0] wrap_up_at_lane0;
  logic [POLS-1:0] wrap_down_at_lane0;
  logic [POLS-1:0] output_saturated;
  logic [POLS-1:0] sym_fifo_deepest;
  logic [POLS-1:0] nco_fifo_deepest;

  logic [POLS-1:0][GAP_W-1:0] window_idle_r;

  for (genvar p = 0; p < POLS; p++) begin : g_probe
    nc_tag_t metric_tag;
    logic [LANES-1:0][PHASES-1:0][METRIC_W-1:0] metric;
    nc_tag_t window_in_tag;
    nc_tag_t window_sum_tag;
    logic [LANES-1:0][PHASES-1:0][SUM_W-1:0] window_sum;
    nc_tag_t unwrap_in_tag;
    logic [LANES-1:0][1:0] increment;
    nc_tag_t round_tag;
    logic [LANES-1:0] round_over;

    assign switch_in_gap[p] = pending && fixed && !switched[p] && !i_valid[p]
        && beat_count[p] == switch_beat;

    always_comb begin
      zero_input[p] = 1'b0;
      saturated_input[p] = 1'b0;
      corner_input[p] = 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        zero_input[p] |= i_sym_i[p][lane] == '0 && i_sym_q[p][lane] == '0;
        saturated_input[p] |= i_sym_i[p][lane] == SYM_MAX || i_sym_i[p][lane] == SYM_MIN
            || i_sym_q[p][lane] == SYM_MAX || i_sym_q[p][lane] == SYM_MIN;
        corner_input[p] |= i_sym_i[p][lane] == SYM_MIN && i_sym_q[p][lane] == SYM_MIN;
      end
      zero_input[p] &= i_valid[p];
      saturated_input[p] &= i_valid[p];
      corner_input[p] &= i_valid[p];
    end

    // metric at the window port
    assign metric_tag = g_pol[p].u_pol.metric_tag;
    assign metric = g_pol[p].u_pol.metric;

    always_comb begin
      metric_ceiling[p] = 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        for (int phase = 0; phase < PHASES; phase++) begin
          metric_ceiling[p] |= metric[lane][phase] == METRIC_MAX;
        end
      end
      metric_ceiling[p] &= metric_tag.valid;
    end

    // window segments, held beats and ties
    assign window_in_tag = g_pol[p].u_pol.u_window.i_tag;
    assign window_cut_old[p] = g_pol[p].u_pol.u_window.leave
        && g_pol[p].u_pol.u_window.window_tag[CENTRE+1].first
        && g_pol[p].u_pol.u_window.held_win_n_r[0] != '0;
    assign window_cut_new[p] = g_pol[p].u_pol.u_window.leave
        && g_pol[p].u_pol.u_window.window_tag[CENTRE].first
        && g_pol[p].u_pol.u_window.window_tag[CENTRE-1].valid
        && g_pol[p].u_pol.u_window.held_win_n_r[0] != '0;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || window_in_tag.valid) begin
        window_idle_r[p] <= '0;
      end else if (window_idle_r[p] != '1) begin
        window_idle_r[p] <= window_idle_r[p] + 1'b1;
      end
    end

    assign window_after_gap[p] = window_in_tag.valid
        && g_pol[p].u_pol.u_window.held_tag_r[HELD_BEATS-1].valid
        && window_idle_r[p] > GAP_W'(LATENCY);

    assign window_sum_tag = g_pol[p].u_pol.u_window.tag_r[SUM_STAGE];
    assign window_sum = g_pol[p].u_pol.u_window.lane_sum;

    always_comb begin
      phase_tie[p] = 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        logic [SUM_W-1:0] least;
        int ties;

        least = window_sum[lane][0];
        for (int phase = 1; phase < PHASES; phase++) begin
          if (window_sum[lane][phase] < least) begin
            least = window_sum[lane][phase];
          end
        end
        ties = 0;
        for (int phase = 0; phase < PHASES; phase++) begin
          ties += int'(window_sum[lane][phase] == least);
        end
        phase_tie[p] |= ties > 1;
      end
      phase_tie[p] &= window_sum_tag.valid;
    end

    // quarter-turn wraps between the last lane and lane 0 of the next beat
    assign unwrap_in_tag = g_pol[p].u_pol.u_unwrap.i_tag;
    assign increment = g_pol[p].u_pol.u_unwrap.increment;
    assign wrap_up_at_lane0[p] = unwrap_in_tag.valid && g_pol[p].u_pol.u_unwrap.has_prev_r
        && increment[0] == 2'd1;
    assign wrap_down_at_lane0[p] = unwrap_in_tag.valid && g_pol[p].u_pol.u_unwrap.has_prev_r
        && increment[0] == 2'd3;

    // rotator rounding beyond the 9-bit output
    assign round_tag = g_pol[p].u_pol.u_out.tag_r[ROUND_STAGE];

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      logic signed [ROUND_W-1:0] round_i;
      logic signed [ROUND_W-1:0] round_q;

      assign round_i = g_pol[p].u_pol.u_out.g_lane[lane].u_rotator.round_i;
      assign round_q = g_pol[p].u_pol.u_out.g_lane[lane].u_rotator.round_q;
      assign round_over[lane] = round_i > ROUND_W'(SYM_MAX) || round_i < ROUND_W'(SYM_MIN)
          || round_q > ROUND_W'(SYM_MAX) || round_q < ROUND_W'(SYM_MIN);
    end

    assign output_saturated[p] = round_tag.valid && round_over != '0;

    // fifo fill
    assign sym_fifo_deepest[p] = 32'(g_pol[p].u_pol.u_out.u_sym_fifo.count_r) == SYM_FIFO_DEEPEST;
    assign nco_fifo_deepest[p] = 32'(g_pol[p].u_pol.u_out.u_nco_fifo.count_r) == NCO_FIFO_DEEPEST;
  end

  // settings of every beat that leaves the datapath
  typedef enum logic [1:0] {
    TRACKER_RUNNING,
    TRACKER_HELD,
    TRACKER_OFF,
    TRACKER_CLEARED
  } tracker_mode_e;

  function automatic tracker_mode_e tracker_mode(nc_bank_t settings);
    if (settings.fot_clear) begin
      return TRACKER_CLEARED;
    end else if (!settings.fot_en) begin
      return TRACKER_OFF;
    end else if (settings.fot_hold) begin
      return TRACKER_HELD;
    end
    return TRACKER_RUNNING;
  endfunction

  covergroup cg_beat with function sample (
      nc_format_e beat_format,
      nc_metric_e beat_metric,
      logic [3:0] beat_win_n,
      tracker_mode_e beat_tracker
  );
    cp_format: coverpoint beat_format {
      bins qpsk = {FMT_QPSK};
      bins qam16 = {FMT_QAM16};
      bins qam64 = {FMT_QAM64};
      bins qam256 = {FMT_QAM256};
    }
    cp_metric: coverpoint beat_metric {bins euclid = {METRIC_EUCLID}; bins pmap = {METRIC_PMAP};}
    x_format_metric: cross cp_format, cp_metric;
    cp_win_n: coverpoint beat_win_n {bins n[] = {[0 : 15]};}
    cp_tracker: coverpoint beat_tracker {
      bins running = {TRACKER_RUNNING};
      bins held = {TRACKER_HELD};
      bins off = {TRACKER_OFF};
      bins cleared = {TRACKER_CLEARED};
    }
  endgroup

  cg_beat beat_cover = new;

  always @(posedge i_clk) begin
    nc_bank_t settings;

    if (i_rst_n) begin
      for (int p = 0; p < POLS; p++) begin
        if (i_done_tag[p].valid) begin
          settings = i_bank[i_done_tag[p].bank];
          beat_cover.sample(settings.fmt, settings.metric, settings.win_n, tracker_mode(settings));
        end
      end
    end
  end

  // commits
  c_commit_target :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) accept && !commit_immediate);
  c_commit_immediate :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) accept && commit_immediate);
  c_commit_with_beat :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) accept && i_valid != '0);
  c_immediate_x_ahead :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      fix_now && count_diff != '0 && !count_diff[BEAT_W-1]);
  c_immediate_y_ahead :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fix_now && count_diff[BEAT_W-1]);
  c_switch_in_gap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) switch_in_gap != '0);
  c_switch_together :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hit == '1);
  c_switch_x_first :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      hit[POL_X] && !hit[POL_Y] && !switched[POL_Y]);
  c_switch_y_first :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      hit[POL_Y] && !hit[POL_X] && !switched[POL_X]);
  c_epoch_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) complete && active_epoch == '1);

  // refusals and bus errors
  c_refuse_pending :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) commit_req && pending);
  c_refuse_draining :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) commit_req && draining);
  c_refuse_late :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      commit_req && refuse_late && !pending && !draining);
  c_refuse_busy_late :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      commit_req && refuse_late && (pending || draining));
  c_refuse_at_switch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) commit_req && complete);
  c_apb_unmapped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) apb_access && apb_reg == REG_NONE);
  c_apb_misaligned :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) apb_access && i_paddr[1:0] != '0);
  c_apb_read_only_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) apb_access && i_pwrite && reg_read_only(
      apb_reg
  ));
  c_apb_write_only_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      apb_access && !i_pwrite && (apb_reg == REG_CTRL || apb_reg == REG_COMMIT));
  c_apb_partial_strobe :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      apb_write && i_pstrb != '0 && i_pstrb != '1);
  c_staging_write_busy :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      apb_write && apb_reg >= REG_CFG && (pending || draining));
  c_valid_mismatch_x :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid[POL_X] && !i_valid[POL_Y]);
  c_valid_mismatch_y :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid[POL_Y] && !i_valid[POL_X]);

  // input and output corners
  c_input_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) zero_input != '0);
  c_input_saturated :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) saturated_input != '0);
  c_input_corner :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) corner_input != '0);
  c_metric_ceiling :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) metric_ceiling != '0);
  c_output_saturated :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) output_saturated != '0);

  // window and phase decision
  c_window_cut_old :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) window_cut_old != '0);
  c_window_cut_new :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) window_cut_new != '0);
  c_window_after_gap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) window_after_gap != '0);
  c_phase_tie :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) phase_tie != '0);

  // unwrap and slips
  c_wrap_up_at_lane0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) wrap_up_at_lane0 != '0);
  c_wrap_down_at_lane0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) wrap_down_at_lane0 != '0);
  c_slip_none :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_slip_valid[POL_X] && i_slip_count[POL_X] == '0
      || i_slip_valid[POL_Y] && i_slip_count[POL_Y] == '0);
  c_slip_one :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_slip_valid[POL_X] && i_slip_count[POL_X] == SLIP_CNT_W'(1)
      || i_slip_valid[POL_Y] && i_slip_count[POL_Y] == SLIP_CNT_W'(1));
  c_slip_several :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_slip_valid[POL_X] && i_slip_count[POL_X] > SLIP_CNT_W'(1)
      || i_slip_valid[POL_Y] && i_slip_count[POL_Y] > SLIP_CNT_W'(1));

  // tracker near the offset limit
  c_freq_high_positive :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $signed(
      i_freq[POL_X]
  ) >= FREQ_NEAR_LIMIT || $signed(
      i_freq[POL_Y]
  ) >= FREQ_NEAR_LIMIT);
  c_freq_high_negative :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $signed(
      i_freq[POL_X]
  ) <= -FREQ_NEAR_LIMIT || $signed(
      i_freq[POL_Y]
  ) <= -FREQ_NEAR_LIMIT);

  // fifo depth
  c_sym_fifo_deepest :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) sym_fifo_deepest != '0);
  c_nco_fifo_deepest :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) nco_fifo_deepest != '0);

  // Reset covers sample the state just before the reset edge, so they take no
  // disable clause. rst_n_r is the reset level one edge earlier.
  c_reset_in_traffic :
  cover property (@(posedge i_clk) !i_rst_n && rst_n_r && in_flight && i_valid != '0);
  c_reset_pending :
  cover property (@(posedge i_clk) !i_rst_n && rst_n_r && pending);
  c_reset_in_transfer :
  cover property (@(posedge i_clk) !i_rst_n && rst_n_r && i_psel);
  c_apb_setup_after_reset :
  cover property (@(posedge i_clk) i_rst_n && !rst_n_r && i_psel && !i_penable);
  c_beat_after_reset :
  cover property (@(posedge i_clk) i_rst_n && !rst_n_r && i_valid != '0);

endmodule

bind nc_top nc_cover u_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_psel      (i_psel),
    .i_penable   (i_penable),
    .i_pwrite    (i_pwrite),
    .i_paddr     (i_paddr),
    .i_pstrb     (i_pstrb),
    .i_valid     (in_valid),
    .i_sym_i     (in_sym_i),
    .i_sym_q     (in_sym_q),
    .i_bank      (bank),
    .i_done_tag  (done_tag),
    .i_slip_valid(slip_valid),
    .i_slip_count(slip_count),
    .i_freq      (freq)
);
