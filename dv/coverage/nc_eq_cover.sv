module nc_eq_cover
  import nc_eq_pkg::*;
  import nc_eq_csr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // apb4
    input logic              i_psel,
    input logic              i_penable,
    input logic [DATA_W-1:0] i_pwdata,
    input logic [STRB_W-1:0] i_pstrb,

    // beats, banks and commands, as nc_eq_top sees them
    input logic                    i_valid,
    input logic                    i_bank,
    input eq_bank_t [         1:0] i_banks,
    input logic                    i_cmd_valid,
    input eq_cmd_e                 i_cmd,
    input logic     [ EQ_POLS-1:0] i_freq_wr,
    input logic                    i_out_valid,
    input logic     [EQ_LANES-1:0] i_x_sat,
    input logic     [EQ_LANES-1:0] i_y_sat,
    input logic                    i_grad_valid,
    input logic                    i_grad_bank,
    input logic                    i_suspend,
    input logic                    i_acc_sat
);

  localparam int GAP_W = $clog2(EQ_D_ADAPT) + 2;
  localparam int TRACE_DEPTH = EQ_TAP_WRITE > EQ_FREQ_WRITE ? EQ_TAP_WRITE : EQ_FREQ_WRITE;

  // register and tap units
  logic    apb_write;
  eq_reg_e apb_reg;
  logic    commit_req;
  logic    commit_accept;
  logic    holding;
  logic    hold_last;
  logic    counter_clear;
  logic    out_sat_counted;
  logic    los_x;
  logic    los_y;
  logic    update_lands;
  logic    in_window;
  logic    replace;
  logic    capture;

  assign apb_write = u_csr.write_access;
  assign apb_reg = u_csr.sel_r.id;
  assign commit_req = u_csr.commit_req;
  assign commit_accept = u_csr.commit_accept;
  assign holding = u_csr.holding;
  assign hold_last = u_csr.hold_r == 1;
  assign counter_clear = u_csr.counter_clear;
  assign out_sat_counted = u_csr.sat_sum_r != '0;
  assign los_x = u_csr.los_x_status_r;
  assign los_y = u_csr.los_y_status_r;
  assign update_lands = u_taps.lands;
  assign in_window = u_taps.discard_r != '0;
  assign replace = i_cmd_valid && i_cmd inside {CMD_LOAD, CMD_CENTRE, CMD_ORTHO};
  assign capture = i_cmd_valid && i_cmd == CMD_CAPTURE;

  // history of the ports
  logic                   rst_n_r;
  logic [TRACE_DEPTH-1:0] entry_trace_r;
  logic [TRACE_DEPTH-1:0] freq_trace_r;
  logic [            2:0] accept_trace_r;
  logic                   cmd_valid_r;
  logic                   holding_r;
  logic                   los_x_r;
  logic                   los_y_r;
  logic [      GAP_W-1:0] idle_r;
  logic                   seen_beat_r;

  always_ff @(posedge i_clk) begin
    rst_n_r <= i_rst_n;
  end

  // element k is k + 1 cycles old
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_trace_r <= '0;
      freq_trace_r <= '0;
      accept_trace_r <= '0;
      cmd_valid_r <= 1'b0;
      holding_r <= 1'b0;
      los_x_r <= 1'b0;
      los_y_r <= 1'b0;
    end else begin
      entry_trace_r <= {entry_trace_r[TRACE_DEPTH-2:0], i_valid};
      freq_trace_r <= {freq_trace_r[TRACE_DEPTH-2:0], i_valid && !i_banks[i_bank].fhold};
      accept_trace_r <= {accept_trace_r[1:0], commit_accept};
      cmd_valid_r <= i_cmd_valid;
      holding_r <= holding;
      los_x_r <= los_x;
      los_y_r <= los_y;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_r <= '0;
      seen_beat_r <= 1'b0;
    end else if (i_valid) begin
      idle_r <= '0;
      seen_beat_r <= 1'b1;
    end else if (idle_r != '1) begin
      idle_r <= idle_r + 1'b1;
    end
  end

  // updates formed at the gradient output
  eq_bank_t grad_settings;
  logic     update_formed;

  assign grad_settings = i_banks[i_grad_bank];
  assign update_formed = i_grad_valid && !i_suspend && !grad_settings.freeze;

  covergroup cg_update with function sample (eq_mode_e update_mode, eq_format_e update_format);
    cp_mode: coverpoint update_mode {
      bins cma = {MODE_CMA}; bins rde = {MODE_RDE}; bins dd = {MODE_DD};
    }
    cp_format: coverpoint update_format {
      bins qpsk = {FMT_QPSK};
      bins qam16 = {FMT_QAM16};
      bins qam64 = {FMT_QAM64};
      bins qam256 = {FMT_QAM256};
    }
    x_mode_format: cross cp_mode, cp_format;
  endgroup

  cg_update update_cover = new;

  always @(posedge i_clk) begin
    if (i_rst_n && update_formed) begin
      update_cover.sample(grad_settings.mode, grad_settings.fmt);
    end
  end

  // adaptation
  c_update_leak :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) update_formed && grad_settings.leak != '0);
  c_update_frozen :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_grad_valid && grad_settings.freeze);
  c_update_discarded :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) u_taps.update_r && in_window);
  c_acc_saturated :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_acc_sat);
  c_dd_car_n_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      update_formed && grad_settings.mode == MODE_DD && grad_settings.car_n == 3'd0);
  c_dd_car_n_seven :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      update_formed && grad_settings.mode == MODE_DD && grad_settings.car_n == 3'd7);

  // tap commands
  c_cmd_load :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_valid && i_cmd == CMD_LOAD);
  c_cmd_capture :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) capture);
  c_cmd_centre :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_valid && i_cmd == CMD_CENTRE);
  c_cmd_ortho :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_valid && i_cmd == CMD_ORTHO);
  c_load_meets_update :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      update_lands && i_cmd_valid && i_cmd == CMD_LOAD);
  c_capture_meets_update :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) update_lands && capture);
  c_centre_meets_update :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      update_lands && i_cmd_valid && i_cmd == CMD_CENTRE);
  c_ortho_meets_update :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      update_lands && i_cmd_valid && i_cmd == CMD_ORTHO);
  c_replace_in_window :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) replace && in_window);
  c_capture_in_window :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) capture && in_window);

  // Two transfers are two cycles apart, so a command and a commit never act in
  // one cycle. These are the nearest cases in either order.
  c_commit_after_cmd :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) commit_accept && cmd_valid_r);
  c_cmd_after_commit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_valid && accept_trace_r[2]);

  // commits
  c_commit_refused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) commit_req && holding);
  c_commit_refused_last :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) commit_req && hold_last);
  c_commit_after_hold :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) commit_accept && holding_r);

  // frequency estimate
  c_freq_write_x :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_freq_wr[0]);
  c_freq_write_y :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_freq_wr[1]);
  c_freq_write_meets_update :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_freq_wr != '0 && freq_trace_r[EQ_FREQ_WRITE-1]);
  c_freq_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_banks[i_bank].fhold);

  // loss of signal, each polarization alone and both
  c_los_x_enter :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) los_x && !los_x_r && !los_y);
  c_los_x_leave :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !los_x && los_x_r && !los_y);
  c_los_y_enter :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) los_y && !los_y_r && !los_x);
  c_los_y_leave :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !los_y && los_y_r && !los_x);
  c_los_both :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) los_x && los_y);

  // output saturation
  c_output_saturated_x :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_out_valid && i_x_sat != '0);
  c_output_saturated_y :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_out_valid && i_y_sat != '0);

  // gaps
  c_gap_one :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && seen_beat_r && idle_r == 1);
  c_gap_long :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && seen_beat_r && 32'(idle_r) > EQ_D_ADAPT);

  // counters and flags against events of the same cycle
  c_clear_with_beat :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) counter_clear && i_valid);
  c_clear_with_saturation :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      counter_clear && (out_sat_counted || i_acc_sat));
  c_errors_write_with_flag :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      apb_write && apb_reg == REG_ERRORS && i_pstrb[0]
      && (i_pwdata[ERRORS_ACC_SAT] && i_acc_sat || i_pwdata[ERRORS_OUT_SAT] && out_sat_counted));

  // bus errors
  c_apb_unmapped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) u_csr.access && apb_reg == REG_NONE);
  c_apb_read_only_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      u_csr.access && u_csr.i_pwrite && reg_read_only(
      apb_reg
  ));
  c_apb_reserved_code :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      u_csr.access && u_csr.i_pwrite && (u_csr.mode_reserved || u_csr.cmd_reserved));

  // Reset covers sample the state just before the reset edge, so they take no
  // disable clause. rst_n_r is the reset level one edge earlier.
  c_reset_in_traffic :
  cover property (@(posedge i_clk) !i_rst_n && rst_n_r && entry_trace_r[EQ_TAP_WRITE-1:0] != '0);
  c_apb_setup_after_reset :
  cover property (@(posedge i_clk) i_rst_n && !rst_n_r && i_psel && !i_penable);
  c_beat_after_reset :
  cover property (@(posedge i_clk) i_rst_n && !rst_n_r && i_valid);

endmodule

bind nc_eq_top nc_eq_cover u_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_psel      (i_psel),
    .i_penable   (i_penable),
    .i_pwdata    (i_pwdata),
    .i_pstrb     (i_pstrb),
    .i_valid     (i_valid),
    .i_bank      (entry_bank),
    .i_banks     (banks),
    .i_cmd_valid (cmd_valid),
    .i_cmd       (cmd),
    .i_freq_wr   (freq_wr),
    .i_out_valid (fir_valid),
    .i_x_sat     (x_sat),
    .i_y_sat     (y_sat),
    .i_grad_valid(grad_valid),
    .i_grad_bank (grad_bank),
    .i_suspend   (suspend),
    .i_acc_sat   (acc_sat)
);
