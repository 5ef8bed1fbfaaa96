module nc_eq_search_derotate
  import nc_eq_pkg::*;
  import nc_trig_pkg::*;
#(
    parameter int LANE_OFFSET = 0,
    parameter int ROT_W       = SYM_W + ROT_FRAC + 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,

    input logic        [FREQ_W-1:0] i_freq,
    input logic signed [ SYM_W-1:0] i_sym_i,
    input logic signed [ SYM_W-1:0] i_sym_q,

    output logic signed [ROT_W-1:0] o_rot_i,
    output logic signed [ROT_W-1:0] o_rot_q
);

  localparam int STAGES = 4;
  localparam int QUARTER_W = ANGLE_W - 2;
  localparam int ANGLE_PROD_W = FREQ_W + REL_W;
  localparam int TURN_SYM_W = SYM_W + 1;
  localparam int PRODUCT_W = TURN_SYM_W + TRIG_W;
  localparam int ROT_SUM_W = PRODUCT_W + 1;
  localparam int ROT_SHIFT = TRIG_FRAC - ROT_FRAC;

  localparam logic signed [ANGLE_PROD_W-1:0] OFFSET = ANGLE_PROD_W'(LANE_OFFSET);
  localparam logic signed [ANGLE_PROD_W-1:0] ANGLE_HALF = ANGLE_PROD_W'(1 << (FREQ_ANGLE_SHIFT - 1));
  localparam logic signed [ROT_SUM_W-1:0] ROT_HALF = ROT_SUM_W'(1 << (ROT_SHIFT - 1));

  logic signed [ANGLE_PROD_W-1:0] angle_full;
  logic        [     ANGLE_W-1:0] angle_r;
  logic signed [       SYM_W-1:0] sym_i_r;
  logic signed [       SYM_W-1:0] sym_q_r;

  logic signed [  TURN_SYM_W-1:0] turn_i;
  logic signed [  TURN_SYM_W-1:0] turn_q;
  logic signed [  TURN_SYM_W-1:0] turn_i_r;
  logic signed [  TURN_SYM_W-1:0] turn_q_r;
  logic signed [      TRIG_W-1:0] cos_r;
  logic signed [      TRIG_W-1:0] sin_r;

  logic signed [   PRODUCT_W-1:0] product_ic_r;
  logic signed [   PRODUCT_W-1:0] product_qs_r;
  logic signed [   PRODUCT_W-1:0] product_qc_r;
  logic signed [   PRODUCT_W-1:0] product_is_r;

  logic signed [   ROT_SUM_W-1:0] rot_i_sum;
  logic signed [   ROT_SUM_W-1:0] rot_q_sum;

  logic        [      STAGES-1:0] valid_r;

  // rotation index of the lane, rnd(offset*F, 6) mod 4096
  assign angle_full = ANGLE_PROD_W'($signed(i_freq)) * OFFSET + ANGLE_HALF;

  always_ff @(posedge i_clk) begin
    angle_r <= ANGLE_W'(angle_full >>> FREQ_ANGLE_SHIFT);
    sym_i_r <= i_sym_i;
    sym_q_r <= i_sym_q;
  end

  // The quadrant turns the symbol rather than the table values. Multiplying
  // by -j is exact, so the products equal those of the unfolded cos and sin.
  always_comb begin
    case (angle_r[ANGLE_W-1-:2])
      2'd0: begin
        turn_i = TURN_SYM_W'(sym_i_r);
        turn_q = TURN_SYM_W'(sym_q_r);
      end
      2'd1: begin
        turn_i = TURN_SYM_W'(sym_q_r);
        turn_q = -TURN_SYM_W'(sym_i_r);
      end
      2'd2: begin
        turn_i = -TURN_SYM_W'(sym_i_r);
        turn_q = -TURN_SYM_W'(sym_q_r);
      end
      default: begin
        turn_i = -TURN_SYM_W'(sym_q_r);
        turn_q = TURN_SYM_W'(sym_i_r);
      end
    endcase
  end

  // quarter-wave lookup
  always_ff @(posedge i_clk) begin
    cos_r <= COS_QUARTER[angle_r[QUARTER_W-1:0]];
    sin_r <= SIN_QUARTER[angle_r[QUARTER_W-1:0]];
    turn_i_r <= turn_i;
    turn_q_r <= turn_q;
  end

  always_ff @(posedge i_clk) begin
    product_ic_r <= turn_i_r * cos_r;
    product_qs_r <= turn_q_r * sin_r;
    product_qc_r <= turn_q_r * cos_r;
    product_is_r <= turn_i_r * sin_r;
  end

  // rotate by minus the angle, two fractional bits kept
  assign rot_i_sum = ROT_SUM_W'(product_ic_r) + ROT_SUM_W'(product_qs_r) + ROT_HALF;
  assign rot_q_sum = ROT_SUM_W'(product_qc_r) - ROT_SUM_W'(product_is_r) + ROT_HALF;

  always_ff @(posedge i_clk) begin
    o_rot_i <= ROT_W'(rot_i_sum >>> ROT_SHIFT);
    o_rot_q <= ROT_W'(rot_q_sum >>> ROT_SHIFT);
  end

  // lane valid, read by the assertions alone
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  // the rounded sums fit the rotated width, because |y| stays below 363
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[STAGES-2] |-> (rot_i_sum >>> ROT_SHIFT) == ROT_SUM_W'(ROT_W'(rot_i_sum >>> ROT_SHIFT))
      && (rot_q_sum >>> ROT_SHIFT) == ROT_SUM_W'(ROT_W'(rot_q_sum >>> ROT_SHIFT)))
  else $error("derotated symbol overflows its width");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[1] |-> cos_r >= 0 && sin_r >= 0)
  else $error("quarter-wave table value negative");

endmodule
