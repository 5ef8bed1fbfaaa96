module nc_pol
  import nc_pkg::*;
(
    input logic           i_clk,
    input logic           i_rst_n,
    input nc_bank_t [1:0] i_bank,

    // stage-0 beat
    input nc_tag_t                        i_tag,
    input logic    [LANES-1:0][SYM_W-1:0] i_sym_i,
    input logic    [LANES-1:0][SYM_W-1:0] i_sym_q,

    output nc_tag_t                          o_tag,
    output logic    [LANES-1:0][  SYM_W-1:0] o_sym_i,
    output logic    [LANES-1:0][  SYM_W-1:0] o_sym_q,
    output logic    [LANES-1:0][  DEC_W-1:0] o_dec,
    output logic    [LANES-1:0][ANGLE_W-1:0] o_phase,

    // status for the register block
    output nc_tag_t                  o_done_tag,
    output logic                     o_slip_valid,
    output logic    [SLIP_CNT_W-1:0] o_slip_count,
    output logic    [     NCO_W-1:0] o_freq
);

  nc_tag_t polar_tag;
  logic [LANES-1:0][MAG_W-1:0] polar_mag;
  logic [LANES-1:0][ANGLE_W-1:0] polar_angle;

  nc_tag_t fot_tag;
  logic [LANES-1:0][MAG_W-1:0] fot_mag;
  logic [LANES-1:0][ANGLE_W-1:0] fot_angle;
  logic [NCO_W-1:0] fot_ph;
  logic [NCO_W-1:0] fot_freq;

  nc_tag_t metric_tag;
  logic [LANES-1:0][PHASES-1:0][METRIC_W-1:0] metric;

  nc_tag_t window_tag;
  logic [LANES-1:0][PIDX_W-1:0] window_pidx;

  nc_tag_t unwrap_tag;
  logic [LANES-1:0][ANGLE_W-1:0] unwrapped;
  logic err_valid;
  logic signed [ERR_W-1:0] err;

  nc_polar u_polar (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_tag  (i_tag),
      .i_sym_i(i_sym_i),
      .i_sym_q(i_sym_q),
      .o_tag  (polar_tag),
      .o_mag  (polar_mag),
      .o_angle(polar_angle)
  );

  nc_fot u_fot (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_bank       (i_bank),
      .i_tag        (polar_tag),
      .i_mag        (polar_mag),
      .i_angle      (polar_angle),
      .i_err_valid  (err_valid),
      .i_err        (err),
      .o_tag        (fot_tag),
      .o_mag        (fot_mag),
      .o_angle      (fot_angle),
      .o_ph         (fot_ph),
      .o_nco_freq   (fot_freq),
      .o_freq_status(o_freq)
  );

  nc_metric u_metric (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_bank  (i_bank),
      .i_tag   (fot_tag),
      .i_mag   (fot_mag),
      .i_angle (fot_angle),
      .o_tag   (metric_tag),
      .o_metric(metric)
  );

  nc_window u_window (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_bank  (i_bank),
      .i_tag   (metric_tag),
      .i_metric(metric),
      .o_tag   (window_tag),
      .o_pidx  (window_pidx)
  );

  nc_unwrap u_unwrap (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_bank      (i_bank),
      .i_tag       (window_tag),
      .i_pidx      (window_pidx),
      .o_tag       (unwrap_tag),
      .o_unwrapped (unwrapped),
      .o_err_valid (err_valid),
      .o_err       (err),
      .o_slip_count(o_slip_count)
  );

  nc_out u_out (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_bank       (i_bank),
      .i_tag        (unwrap_tag),
      .i_unwrapped  (unwrapped),
      .i_pop_tag    (window_tag),
      .i_sym_wr_tag (i_tag),
      .i_sym_wr_i   (i_sym_i),
      .i_sym_wr_q   (i_sym_q),
      .i_nco_wr_tag (fot_tag),
      .i_nco_wr_ph  (fot_ph),
      .i_nco_wr_freq(fot_freq),
      .o_tag        (o_tag),
      .o_sym_i      (o_sym_i),
      .o_sym_q      (o_sym_q),
      .o_dec        (o_dec),
      .o_phase      (o_phase)
  );

  assign o_done_tag   = o_tag;
  assign o_slip_valid = unwrap_tag.valid;

  // beats in flight, for the checks below
  localparam int PIPE_BEATS = LAT_POLAR + LAT_FOT + LAT_METRIC + LAT_WINDOW + LAT_UNWRAP + LAT_OUT;
  localparam int FLIGHT_W = $clog2(PIPE_BEATS + 2);

  logic [FLIGHT_W-1:0] flight_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_r <= '0;
    end else begin
      flight_r <= flight_r + FLIGHT_W'(i_tag.valid) - FLIGHT_W'(o_tag.valid);
    end
  end

  a_no_beat_from_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tag.valid |-> (flight_r != '0));
  a_flight_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flight_r <= FLIGHT_W'(PIPE_BEATS));

endmodule
