module nc_eq_fir
  import nc_eq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                                 i_valid,
    input logic                                 i_bank,
    input logic     [EQ_SAMPLES-1:0][SYM_W-1:0] i_x_smp_i,
    input logic     [EQ_SAMPLES-1:0][SYM_W-1:0] i_x_smp_q,
    input logic     [EQ_SAMPLES-1:0][SYM_W-1:0] i_y_smp_i,
    input logic     [EQ_SAMPLES-1:0][SYM_W-1:0] i_y_smp_q,
    input tap_set_t                             i_taps,

    output logic                           o_valid,
    output logic                           o_bank,
    output logic [EQ_LANES-1:0][SYM_W-1:0] o_x_sym_i,
    output logic [EQ_LANES-1:0][SYM_W-1:0] o_x_sym_q,
    output logic [EQ_LANES-1:0][SYM_W-1:0] o_y_sym_i,
    output logic [EQ_LANES-1:0][SYM_W-1:0] o_y_sym_q,
    output logic [EQ_LANES-1:0]            o_x_sat,
    output logic [EQ_LANES-1:0]            o_y_sat,

    output logic [WIN_SAMPLES-1:0][SYM_W-1:0] o_win_x_i,
    output logic [WIN_SAMPLES-1:0][SYM_W-1:0] o_win_x_q,
    output logic [WIN_SAMPLES-1:0][SYM_W-1:0] o_win_y_i,
    output logic [WIN_SAMPLES-1:0][SYM_W-1:0] o_win_y_q
);

  // stages, in cycles after the entry cycle
  localparam int STAGE_IN = 1;
  localparam int STAGE_CLAMP = EQ_LAT_FIR - 1;
  localparam int STAGE_OUT = EQ_LAT_FIR;

  // samples of a polarization in the input stage, the history first
  localparam int SPAN = EQ_HIST + EQ_SAMPLES;
  localparam int WIN_START = WIN_FIRST + EQ_HIST;

  if (EQ_GROUPS * EQ_GROUP_LANES != EQ_LANES) begin : g_check_groups
    $error("nc_eq_fir: EQ_LANES must be a multiple of EQ_GROUP_LANES");
  end

  if (EQ_HIST != EQ_TAPS - 2 || WIN_START < 0 || WIN_START + WIN_SAMPLES > SPAN) begin : g_check_span
    $error("nc_eq_fir: the window must lie inside the history and the beat");
  end

  if (EQ_TAP_READ != STAGE_IN - EQ_COPY_DEPTH) begin : g_check_tap_read
    $error("nc_eq_fir: the tap copies must be read in the input stage");
  end

  // beat tag
  logic [STAGE_OUT:STAGE_IN] valid_r;
  logic [STAGE_OUT:STAGE_IN] bank_r;
  logic [EQ_GROUPS-1:0] valid_group_r;

  // samples of the input stage
  csym_t [EQ_POLS-1:0][EQ_SAMPLES-1:0] smp_r;
  csym_t [EQ_POLS-1:0][EQ_HIST-1:0] hist_r;
  csym_t [EQ_POLS-1:0][SPAN-1:0] span;

  // tap copies
  tap_set_t copy_r[EQ_GROUPS];

  // lane outputs
  csym_t [EQ_LANES-1:0][EQ_POLS-1:0] sym;
  logic [EQ_LANES-1:0][EQ_POLS-1:0] sat;

  // input register
  always_ff @(posedge i_clk) begin
    for (int m = 0; m < EQ_SAMPLES; m++) begin
      smp_r[0][m].re <= i_x_smp_i[m];
      smp_r[0][m].im <= i_x_smp_q[m];
      smp_r[1][m].re <= i_y_smp_i[m];
      smp_r[1][m].im <= i_y_smp_q[m];
    end
  end

  // The history is taken from the input stage one cycle after entry, so that it still holds the
  // previous beat's samples while the beat itself is in that stage.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist_r <= '0;
    end else if (valid_r[STAGE_IN]) begin
      for (int b = 0; b < EQ_POLS; b++) begin
        hist_r[b] <= smp_r[b][EQ_SAMPLES-1-:EQ_HIST];
      end
    end
  end

  for (genvar b = 0; b < EQ_POLS; b++) begin : g_span
    assign span[b] = {smp_r[b], hist_r[b]};
  end

  // one copy of the taps per group, kept apart in synthesis
  (* keep *)
  always_ff @(posedge i_clk) begin
    for (int g = 0; g < EQ_GROUPS; g++) begin
      copy_r[g] <= i_taps;
    end
  end

  // valid and bank through the pipeline, and a valid copy per group for the clamp stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      bank_r <= '0;
      valid_group_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGE_OUT-1:STAGE_IN], i_valid};
      bank_r <= {bank_r[STAGE_OUT-1:STAGE_IN], i_bank};
      valid_group_r <= {EQ_GROUPS{valid_r[STAGE_CLAMP-1]}};
    end
  end

  assign o_valid = valid_r[STAGE_OUT];
  assign o_bank  = bank_r[STAGE_OUT];

  // lane j ends with sample 2j+1, which is span element 2j+1+EQ_HIST
  for (genvar lane = 0; lane < EQ_LANES; lane++) begin : g_lane
    localparam int GROUP = lane / EQ_GROUP_LANES;

    csym_t [EQ_POLS-1:0][EQ_TAPS-1:0] lane_smp;

    for (genvar n = 0; n < EQ_TAPS; n++) begin : g_tap
      assign lane_smp[0][n] = span[0][2*lane+1+EQ_HIST-n];
      assign lane_smp[1][n] = span[1][2*lane+1+EQ_HIST-n];
    end

    nc_eq_fir_lane u_lane (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_smp  (lane_smp),
        .i_taps (copy_r[GROUP]),
        .i_valid(valid_group_r[GROUP]),
        .o_sym  (sym[lane]),
        .o_sat  (sat[lane])
    );

    assign o_x_sym_i[lane] = sym[lane][0].re;
    assign o_x_sym_q[lane] = sym[lane][0].im;
    assign o_y_sym_i[lane] = sym[lane][1].re;
    assign o_y_sym_q[lane] = sym[lane][1].im;
    assign o_x_sat[lane]   = sat[lane][0];
    assign o_y_sat[lane]   = sat[lane][1];
  end

  // adaptation window of the beat in the input stage
  for (genvar i = 0; i < WIN_SAMPLES; i++) begin : g_win
    assign o_win_x_i[i] = span[0][WIN_START+i].re;
    assign o_win_x_q[i] = span[0][WIN_START+i].im;
    assign o_win_y_i[i] = span[1][WIN_START+i].re;
    assign o_win_y_q[i] = span[1][WIN_START+i].im;
  end

  // fixed latency
  a_valid_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |-> ##EQ_LAT_FIR o_valid == $past(
      i_valid, EQ_LAT_FIR
  ))
  else $error("valid does not pass nc_eq_fir in EQ_LAT_FIR cycles");

  a_bank_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##EQ_LAT_FIR
      o_valid && o_bank == $past(
      i_bank, EQ_LAT_FIR
  ))
  else $error("bank does not pass nc_eq_fir with its beat");

  // known beats in, known symbols out
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid))
  else $error("unknown input valid");

  a_input_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(
      {i_bank, i_x_smp_i, i_x_smp_q, i_y_smp_i, i_y_smp_q}
  ))
  else $error("valid beat with unknown bank or samples");

  a_taps_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[STAGE_IN] |-> !$isunknown(
      copy_r[0]
  ))
  else $error("valid beat in the input stage with unknown taps");

  a_output_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(
      {o_x_sym_i, o_x_sym_q, o_y_sym_i, o_y_sym_q, o_x_sat, o_y_sat}
  ))
  else $error("valid beat with unknown symbols");

  // saturation only with a beat
  a_sat_with_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|{o_x_sat, o_y_sat}) |-> o_valid)
  else $error("saturation flag without a valid beat");

  // group copies follow the pipeline
  for (genvar g = 0; g < EQ_GROUPS; g++) begin : g_check_group
    a_group_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_group_r[g] == valid_r[STAGE_CLAMP])
    else $error("group %0d: valid bit of the clamp stage differs from the pipeline", g);
  end

endmodule
