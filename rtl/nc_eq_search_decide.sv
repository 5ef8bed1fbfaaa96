module nc_eq_search_decide
  import nc_eq_pkg::*;
  import nc_trig_pkg::*;
#(
    parameter int LANE_OFFSET = 0,
    parameter int ROT_W       = SYM_W + ROT_FRAC + 1,
    parameter int THR_W       = GRID_W + 6,
    parameter int LEVELS      = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,

    input logic        [PIDX_W-1:0] i_index,
    input logic        [FREQ_W-1:0] i_freq,
    input logic signed [ ROT_W-1:0] i_rot_i,
    input logic signed [ ROT_W-1:0] i_rot_q,

    input logic [LEVELS-1:1][THR_W-1:0] i_thr,
    input logic [LEVELS-1:1]            i_thr_en,
    input logic [GRID_W-1:0]            i_grid,

    output logic signed [DD_W-1:0] o_dd_i,
    output logic signed [DD_W-1:0] o_dd_q
);

  localparam int STAGES = 6;
  localparam int LEVEL_W = $clog2(LEVELS);
  localparam int QUARTER_W = ANGLE_W - 2;
  localparam int ANGLE_PROD_W = FREQ_W + REL_W;
  localparam int PHASE_SHIFT = FREQ_ANGLE_SHIFT + $clog2(PHASE_STEP);
  localparam int TEST_PROD_W = ROT_W + TRIG_W;
  localparam int TEST_SUM_W = TEST_PROD_W + 1;
  localparam int SCALE_W = GRID_W + TRIG_W + 1;
  localparam int ODD_W = LEVEL_W + 1;
  localparam int DD_PROD_W = SCALE_W + ODD_W;
  localparam int DD_SUM_W = DD_PROD_W + 1;
  localparam int DD_SHIFT = TRIG_FRAC - DD_FRAC;

  localparam logic signed [ANGLE_PROD_W-1:0] OFFSET = ANGLE_PROD_W'(LANE_OFFSET);
  localparam logic signed [ANGLE_PROD_W-1:0] ANGLE_HALF = ANGLE_PROD_W'(1 << (FREQ_ANGLE_SHIFT - 1));
  localparam logic signed [TEST_SUM_W-1:0] TEST_HALF = TEST_SUM_W'(1 << (TRIG_FRAC - 1));
  localparam logic signed [DD_SUM_W-1:0] DD_HALF = DD_SUM_W'(1 << (DD_SHIFT - 1));

  logic signed [ANGLE_PROD_W-1:0] freq_wide;
  logic signed [ANGLE_PROD_W-1:0] phase_wide;
  logic signed [ANGLE_PROD_W-1:0] angle_full;
  logic        [     ANGLE_W-1:0] angle_r;
  logic signed [      TRIG_W-1:0] test_cos_r;
  logic signed [      TRIG_W-1:0] test_sin_r;
  logic signed [       ROT_W-1:0] rot_i_r;
  logic signed [       ROT_W-1:0] rot_q_r;

  logic signed [ TEST_PROD_W-1:0] product_ic_r;
  logic signed [ TEST_PROD_W-1:0] product_qs_r;
  logic signed [ TEST_PROD_W-1:0] product_qc_r;
  logic signed [ TEST_PROD_W-1:0] product_is_r;
  logic        [             1:0] quadrant_r;
  logic        [      TRIG_W-1:0] cos_quarter_r;
  logic        [      TRIG_W-1:0] sin_quarter_r;

  logic signed [  TEST_SUM_W-1:0] test_i_sum;
  logic signed [  TEST_SUM_W-1:0] test_q_sum;
  logic signed [       ROT_W-1:0] test_i_r;
  logic signed [       ROT_W-1:0] test_q_r;
  logic signed [      TRIG_W-1:0] cos_nxt;
  logic signed [      TRIG_W-1:0] sin_nxt;
  logic signed [      TRIG_W-1:0] cos_r;
  logic signed [      TRIG_W-1:0] sin_r;

  logic        [     LEVEL_W-1:0] level_i_r;
  logic        [     LEVEL_W-1:0] level_q_r;
  logic                           neg_i_r;
  logic                           neg_q_r;
  logic signed [     SCALE_W-1:0] grid_cos_r;
  logic signed [     SCALE_W-1:0] grid_sin_r;

  logic signed [   DD_PROD_W-1:0] dec_i_cos_r;
  logic signed [   DD_PROD_W-1:0] dec_q_sin_r;
  logic signed [   DD_PROD_W-1:0] dec_i_sin_r;
  logic signed [   DD_PROD_W-1:0] dec_q_cos_r;
  logic signed [    DD_SUM_W-1:0] dd_i_sum;
  logic signed [    DD_SUM_W-1:0] dd_q_sum;

  logic        [      STAGES-1:0] valid_r;

  // Carrier index of the winner, 32*bw + rnd(offset*F, 6) mod 4096. Adding
  // bw*32 ahead of the rounding shift is exact, because it is a multiple of 64 there.
  assign freq_wide  = ANGLE_PROD_W'($signed(i_freq));
  assign phase_wide = ANGLE_PROD_W'(i_index) << PHASE_SHIFT;
  assign angle_full = freq_wide * OFFSET + ANGLE_HALF + phase_wide;

  always_ff @(posedge i_clk) begin
    angle_r <= ANGLE_W'(angle_full >>> FREQ_ANGLE_SHIFT);
    test_cos_r <= COS_QUARTER[QUARTER_W'(PHASE_STEP*i_index)];
    test_sin_r <= SIN_QUARTER[QUARTER_W'(PHASE_STEP*i_index)];
    rot_i_r <= i_rot_i;
    rot_q_r <= i_rot_q;
  end

  // symbol at the winning phase, and the table values of the carrier
  always_ff @(posedge i_clk) begin
    product_ic_r <= rot_i_r * test_cos_r;
    product_qs_r <= rot_q_r * test_sin_r;
    product_qc_r <= rot_q_r * test_cos_r;
    product_is_r <= rot_i_r * test_sin_r;
    quadrant_r <= angle_r[ANGLE_W-1-:2];
    cos_quarter_r <= COS_QUARTER[angle_r[QUARTER_W-1:0]];
    sin_quarter_r <= SIN_QUARTER[angle_r[QUARTER_W-1:0]];
  end

  assign test_i_sum = TEST_SUM_W'(product_ic_r) + TEST_SUM_W'(product_qs_r) + TEST_HALF;
  assign test_q_sum = TEST_SUM_W'(product_qc_r) - TEST_SUM_W'(product_is_r) + TEST_HALF;

  always_comb begin
    case (quadrant_r)
      2'd0: begin
        cos_nxt = cos_quarter_r;
        sin_nxt = sin_quarter_r;
      end
      2'd1: begin
        cos_nxt = -sin_quarter_r;
        sin_nxt = cos_quarter_r;
      end
      2'd2: begin
        cos_nxt = -cos_quarter_r;
        sin_nxt = -sin_quarter_r;
      end
      default: begin
        cos_nxt = sin_quarter_r;
        sin_nxt = -cos_quarter_r;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    test_i_r <= ROT_W'(test_i_sum >>> TRIG_FRAC);
    test_q_r <= ROT_W'(test_q_sum >>> TRIG_FRAC);
    cos_r <= cos_nxt;
    sin_r <= sin_nxt;
  end

  // decision
  nc_eq_search_slice #(
      .SYM_IN_W(ROT_W),
      .THR_W   (THR_W),
      .LEVELS  (LEVELS)
  ) u_slice (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (valid_r[2]),
      .i_sym_i  (test_i_r),
      .i_sym_q  (test_q_r),
      .i_thr    (i_thr),
      .i_thr_en (i_thr_en),
      .o_level_i(level_i_r),
      .o_level_q(level_q_r),
      .o_neg_i  (neg_i_r),
      .o_neg_q  (neg_q_r)
  );

  // The decision is (2m+1)*G with a sign, so G scales the carrier while the
  // slicer runs, and the level and sign then pick a small odd multiple of it.
  always_ff @(posedge i_clk) begin
    grid_cos_r <= SCALE_W'($signed({1'b0, i_grid})) * SCALE_W'(cos_r);
    grid_sin_r <= SCALE_W'($signed({1'b0, i_grid})) * SCALE_W'(sin_r);
  end

  function automatic logic signed [DD_PROD_W-1:0] odd_times(logic [LEVEL_W-1:0] level, logic neg,
                                                            logic signed [SCALE_W-1:0] scale);
    logic signed [DD_PROD_W-1:0] product;

    product = DD_PROD_W'($signed({1'b0, level, 1'b1})) * DD_PROD_W'(scale);
    return neg ? -product : product;
  endfunction

  // turn the decision by the carrier, four fractional bits kept
  always_ff @(posedge i_clk) begin
    dec_i_cos_r <= odd_times(level_i_r, neg_i_r, grid_cos_r);
    dec_q_sin_r <= odd_times(level_q_r, neg_q_r, grid_sin_r);
    dec_i_sin_r <= odd_times(level_i_r, neg_i_r, grid_sin_r);
    dec_q_cos_r <= odd_times(level_q_r, neg_q_r, grid_cos_r);
  end

  assign dd_i_sum = DD_SUM_W'(dec_i_cos_r) - DD_SUM_W'(dec_q_sin_r) + DD_HALF;
  assign dd_q_sum = DD_SUM_W'(dec_i_sin_r) + DD_SUM_W'(dec_q_cos_r) + DD_HALF;

  always_ff @(posedge i_clk) begin
    o_dd_i <= DD_W'(dd_i_sum >>> DD_SHIFT);
    o_dd_q <= DD_W'(dd_q_sum >>> DD_SHIFT);
  end

  // lane valid, read by the assertions alone
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[1] |-> (test_i_sum >>> TRIG_FRAC) == TEST_SUM_W'(ROT_W'(test_i_sum >>> TRIG_FRAC))
      && (test_q_sum >>> TRIG_FRAC) == TEST_SUM_W'(ROT_W'(test_q_sum >>> TRIG_FRAC)))
  else $error("symbol at the winning phase overflows its width");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[STAGES-2] |-> (dd_i_sum >>> DD_SHIFT) == DD_SUM_W'(DD_W'(dd_i_sum >>> DD_SHIFT))
      && (dd_q_sum >>> DD_SHIFT) == DD_SUM_W'(DD_W'(dd_q_sum >>> DD_SHIFT)))
  else $error("turned decision overflows its width");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[STAGES-1] |-> !$isunknown(
      o_dd_i
  ) && !$isunknown(
      o_dd_q
  ))
  else $error("DD term unknown for a valid lane");

endmodule
