module nc_eq_top
  import nc_eq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // apb4
    input  logic        i_psel,
    input  logic        i_penable,
    input  logic        i_pwrite,
    input  logic [11:0] i_paddr,
    input  logic [31:0] i_pwdata,
    input  logic [ 3:0] i_pstrb,
    input  logic [ 2:0] i_pprot,
    output logic        o_pready,
    output logic [31:0] o_prdata,
    output logic        o_pslverr,

    // input beat
    input logic                             i_valid,
    input logic [EQ_SAMPLES-1:0][SYM_W-1:0] i_x_smp_i,
    input logic [EQ_SAMPLES-1:0][SYM_W-1:0] i_x_smp_q,
    input logic [EQ_SAMPLES-1:0][SYM_W-1:0] i_y_smp_i,
    input logic [EQ_SAMPLES-1:0][SYM_W-1:0] i_y_smp_q,

    // output beat
    output logic                           o_valid,
    output logic [EQ_LANES-1:0][SYM_W-1:0] o_x_sym_i,
    output logic [EQ_LANES-1:0][SYM_W-1:0] o_x_sym_q,
    output logic [EQ_LANES-1:0][SYM_W-1:0] o_y_sym_i,
    output logic [EQ_LANES-1:0][SYM_W-1:0] o_y_sym_q
);

  // settings and commands
  logic                                    entry_bank;
  eq_bank_t  [            1:0]             banks;
  logic                                    cmd_valid;
  eq_cmd_e                                 cmd;
  acc_set_t                                staged;
  acc_set_t                                snapshot;
  logic      [    EQ_POLS-1:0]             freq_wr;
  logic      [     FREQ_W-1:0]             freq_wr_data;
  logic      [    EQ_POLS-1:0][FREQ_W-1:0] freq;
  logic                                    epm_clear;
  logic      [    EQ_POLS-1:0][ EPM_W-1:0] epm;

  // filter
  tap_set_t                                taps;
  logic                                    fir_valid;
  logic                                    fir_bank;
  logic      [   EQ_LANES-1:0][ SYM_W-1:0] fir_x_sym_i;
  logic      [   EQ_LANES-1:0][ SYM_W-1:0] fir_x_sym_q;
  logic      [   EQ_LANES-1:0][ SYM_W-1:0] fir_y_sym_i;
  logic      [   EQ_LANES-1:0][ SYM_W-1:0] fir_y_sym_q;
  logic      [   EQ_LANES-1:0]             x_sat;
  logic      [   EQ_LANES-1:0]             y_sat;
  logic      [WIN_SAMPLES-1:0][ SYM_W-1:0] win_x_i;
  logic      [WIN_SAMPLES-1:0][ SYM_W-1:0] win_x_q;
  logic      [WIN_SAMPLES-1:0][ SYM_W-1:0] win_y_i;
  logic      [WIN_SAMPLES-1:0][ SYM_W-1:0] win_y_q;

  // adaptation
  logic                                    err_valid;
  logic                                    err_bank;
  logic      [ADAPT_LANES-1:0][ ERR_W-1:0] err_x_i;
  logic      [ADAPT_LANES-1:0][ ERR_W-1:0] err_x_q;
  logic      [ADAPT_LANES-1:0][ ERR_W-1:0] err_y_i;
  logic      [ADAPT_LANES-1:0][ ERR_W-1:0] err_y_q;
  logic                                    grad_valid;
  logic                                    grad_bank;
  logic                                    suspend;
  logic                                    los_x;
  logic                                    los_y;
  grad_set_t                               grad;
  logic                                    acc_sat;

  nc_eq_csr u_csr (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_psel        (i_psel),
      .i_penable     (i_penable),
      .i_pwrite      (i_pwrite),
      .i_paddr       (i_paddr),
      .i_pwdata      (i_pwdata),
      .i_pstrb       (i_pstrb),
      .i_pprot       (i_pprot),
      .o_pready      (o_pready),
      .o_prdata      (o_prdata),
      .o_pslverr     (o_pslverr),
      .i_valid       (i_valid),
      .o_bank        (entry_bank),
      .o_banks       (banks),
      .o_cmd_valid   (cmd_valid),
      .o_cmd         (cmd),
      .o_staged      (staged),
      .i_snapshot    (snapshot),
      .o_freq_wr     (freq_wr),
      .o_freq_wr_data(freq_wr_data),
      .i_freq        (freq),
      .o_epm_clear   (epm_clear),
      .i_epm         (epm),
      .i_out_valid   (fir_valid),
      .i_x_sat       (x_sat),
      .i_y_sat       (y_sat),
      .i_acc_sat     (acc_sat),
      .i_los_valid   (grad_valid),
      .i_los_x       (los_x),
      .i_los_y       (los_y)
  );

  nc_eq_fir u_fir (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (i_valid),
      .i_bank   (entry_bank),
      .i_x_smp_i(i_x_smp_i),
      .i_x_smp_q(i_x_smp_q),
      .i_y_smp_i(i_y_smp_i),
      .i_y_smp_q(i_y_smp_q),
      .i_taps   (taps),
      .o_valid  (fir_valid),
      .o_bank   (fir_bank),
      .o_x_sym_i(fir_x_sym_i),
      .o_x_sym_q(fir_x_sym_q),
      .o_y_sym_i(fir_y_sym_i),
      .o_y_sym_q(fir_y_sym_q),
      .o_x_sat  (x_sat),
      .o_y_sat  (y_sat),
      .o_win_x_i(win_x_i),
      .o_win_x_q(win_x_q),
      .o_win_y_i(win_y_i),
      .o_win_y_q(win_y_q)
  );

  nc_eq_err u_err (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (fir_valid),
      .i_bank        (fir_bank),
      .i_x_sym_i     (fir_x_sym_i),
      .i_x_sym_q     (fir_x_sym_q),
      .i_y_sym_i     (fir_y_sym_i),
      .i_y_sym_q     (fir_y_sym_q),
      .i_banks       (banks),
      .i_freq_wr     (freq_wr),
      .i_freq_wr_data(freq_wr_data),
      .i_epm_clear   (epm_clear),
      .o_freq        (freq),
      .o_epm         (epm),
      .o_valid       (err_valid),
      .o_bank        (err_bank),
      .o_err_x_i     (err_x_i),
      .o_err_x_q     (err_x_q),
      .o_err_y_i     (err_y_i),
      .o_err_y_q     (err_y_q)
  );

  nc_eq_grad u_grad (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_win_x_i(win_x_i),
      .i_win_x_q(win_x_q),
      .i_win_y_i(win_y_i),
      .i_win_y_q(win_y_q),
      .i_valid  (err_valid),
      .i_bank   (err_bank),
      .i_err_x_i(err_x_i),
      .i_err_x_q(err_x_q),
      .i_err_y_i(err_y_i),
      .i_err_y_q(err_y_q),
      .i_banks  (banks),
      .o_valid  (grad_valid),
      .o_bank   (grad_bank),
      .o_suspend(suspend),
      .o_los_x  (los_x),
      .o_los_y  (los_y),
      .o_grad   (grad)
  );

  nc_eq_taps u_taps (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (grad_valid),
      .i_bank     (grad_bank),
      .i_suspend  (suspend),
      .i_grad     (grad),
      .i_banks    (banks),
      .i_cmd_valid(cmd_valid),
      .i_cmd      (cmd),
      .i_staged   (staged),
      .o_snapshot (snapshot),
      .o_taps     (taps),
      .o_acc_sat  (acc_sat)
  );

  assign o_valid   = fir_valid;
  assign o_x_sym_i = fir_x_sym_i;
  assign o_x_sym_q = fir_x_sym_q;
  assign o_y_sym_i = fir_y_sym_i;
  assign o_y_sym_q = fir_y_sym_q;

`ifndef SYNTHESIS
  localparam int TRACE_DEPTH = EQ_LAT_FIR + EQ_LAT_ERR + EQ_LAT_GRAD;

  logic [TRACE_DEPTH-1:0] valid_trace_r;
  logic [TRACE_DEPTH-1:0] bank_trace_r;

  // entry valid and bank, element k is k + 1 cycles old
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_trace_r <= '0;
      bank_trace_r  <= '0;
    end else begin
      valid_trace_r <= {valid_trace_r[TRACE_DEPTH-2:0], i_valid};
      bank_trace_r  <= {bank_trace_r[TRACE_DEPTH-2:0], entry_bank};
    end
  end

  // fixed latency, and every beat keeps the bank of its entry cycle
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == valid_trace_r[EQ_LAT_FIR-1])
  else $error("output valid off the fixed latency");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      err_valid == valid_trace_r[EQ_LAT_FIR+EQ_LAT_ERR-1])
  else $error("error valid off its latency");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grad_valid == valid_trace_r[TRACE_DEPTH-1])
  else $error("gradient valid off its latency");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fir_valid |-> fir_bank == bank_trace_r[EQ_LAT_FIR-1])
  else $error("filter output carries the wrong bank");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      err_valid |-> err_bank == bank_trace_r[EQ_LAT_FIR+EQ_LAT_ERR-1])
  else $error("error carries the wrong bank");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grad_valid |-> grad_bank == bank_trace_r[TRACE_DEPTH-1])
  else $error("gradient carries the wrong bank");
`endif

endmodule
