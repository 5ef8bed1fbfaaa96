module nc_eq_search_derotate
  import nc_eq_pkg::*;
  import nc_trig_pkg::*;
#(
    parameter int LANE_OFFSET = 0,
    parameter int ROT_W       = SYM_W + ROT_FRAC + 1,
    parameter int COPIES      = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,

    input logic        [FREQ_W-1:0] i_freq,
    input logic signed [ SYM_W-1:0] i_sym_i,
    input logic signed [ SYM_W-1:0] i_sym_q,

    output logic signed [COPIES-1:0][ROT_W-1:0] o_rot_i,
    output logic signed [COPIES-1:0][ROT_W-1:0] o_rot_q
);

  localparam int STAGES = 6;
  localparam int QUARTER_W = ANGLE_W - 2;
  localparam int BANKS = 4;
  localparam int BANK_W = QUARTER_W - $clog2(BANKS);
  localparam int ANGLE_PROD_W = FREQ_W + REL_W;
  localparam int TURN_SYM_W = SYM_W + 1;
  localparam int TRIG_LOW_W = TRIG_W / 2;
  localparam int TRIG_HIGH_W = TRIG_W - TRIG_LOW_W;
  localparam int PART_W = TURN_SYM_W + TRIG_HIGH_W + 1;
  localparam int PRODUCT_W = TURN_SYM_W + TRIG_W;
  localparam int ROT_SUM_W = PRODUCT_W + 2;
  localparam int ROT_SHIFT = TRIG_FRAC - ROT_FRAC;

  localparam logic signed [ANGLE_PROD_W-1:0] OFFSET = ANGLE_PROD_W'(LANE_OFFSET);
  localparam logic signed [ANGLE_PROD_W-1:0] ANGLE_HALF = ANGLE_PROD_W'(1 << (FREQ_ANGLE_SHIFT - 1));
  localparam logic signed [ROT_SUM_W-1:0] ROT_HALF = ROT_SUM_W'(1 << (ROT_SHIFT - 1));

  typedef logic signed [PART_W-1:0] part_t;
  typedef logic [TRIG_W-1:0] trig_t;

  logic        [       FREQ_W-1:0]             freq_r;
  logic signed [        SYM_W-1:0]             sym_i_r      [3];
  logic signed [        SYM_W-1:0]             sym_q_r      [3];
  logic signed [ ANGLE_PROD_W-1:0]             angle_full;
  logic        [      ANGLE_W-1:0]             angle_nxt;
  logic        [ ANGLE_W-1:BANK_W]             angle_high_r;
  logic        [        BANKS-1:0][BANK_W-1:0] index_r;

  trig_t       [        BANKS-1:0]             cos_bank_r;
  trig_t       [        BANKS-1:0]             sin_bank_r;
  logic        [$clog2(BANKS)-1:0]             bank_r;
  logic        [              1:0]             quadrant_r;

  logic signed [   TURN_SYM_W-1:0]             turn_i;
  logic signed [   TURN_SYM_W-1:0]             turn_q;
  logic signed [   TURN_SYM_W-1:0]             turn_i_r;
  logic signed [   TURN_SYM_W-1:0]             turn_q_r;
  logic signed [       TRIG_W-1:0]             cos_r;
  logic signed [       TRIG_W-1:0]             sin_r;

  part_t                                       ic_high_r;
  part_t                                       ic_low_r;
  part_t                                       qs_high_r;
  part_t                                       qs_low_r;
  part_t                                       qc_high_r;
  part_t                                       qc_low_r;
  part_t                                       is_high_r;
  part_t                                       is_low_r;

  logic signed [    ROT_SUM_W-1:0]             rot_i_sum;
  logic signed [    ROT_SUM_W-1:0]             rot_q_sum;

  logic        [       STAGES-1:0]             valid_r;

  // F is copied into every lane, kept apart in synthesis, so that no stage
  // drives it across the search
  (* keep *)
  always_ff @(posedge i_clk) begin
    freq_r <= i_freq;
  end

  always_ff @(posedge i_clk) begin
    sym_i_r[0] <= i_sym_i;
    sym_q_r[0] <= i_sym_q;
    for (int stage = 1; stage < 3; stage++) begin
      sym_i_r[stage] <= sym_i_r[stage-1];
      sym_q_r[stage] <= sym_q_r[stage-1];
    end
  end

  // rotation index of the lane, rnd(offset*F, 6) mod 4096
  assign angle_full = ANGLE_PROD_W'($signed(freq_r)) * OFFSET + ANGLE_HALF;
  assign angle_nxt  = ANGLE_W'(angle_full >>> FREQ_ANGLE_SHIFT);

  always_ff @(posedge i_clk) begin
    angle_high_r <= angle_nxt[ANGLE_W-1:BANK_W];
  end

  // one copy of the table index for each bank, to spread its load
  (* keep *)
  always_ff @(posedge i_clk) begin
    for (int bank = 0; bank < BANKS; bank++) begin
      index_r[bank] <= angle_nxt[BANK_W-1:0];
    end
  end

  // quarter-wave lookup, four banks, then the bank of the index
  always_ff @(posedge i_clk) begin
    for (int bank = 0; bank < BANKS; bank++) begin
      cos_bank_r[bank] <= COS_QUARTER[{$clog2(BANKS)'(bank), index_r[bank]}];
      sin_bank_r[bank] <= SIN_QUARTER[{$clog2(BANKS)'(bank), index_r[bank]}];
    end
    bank_r <= angle_high_r[QUARTER_W-1:BANK_W];
    quadrant_r <= angle_high_r[ANGLE_W-1-:2];
  end

  // The quadrant turns the symbol rather than the table values. Multiplying
  // by -j is exact, so the products equal those of the unfolded cos and sin.
  always_comb begin
    case (quadrant_r)
      2'd0: begin
        turn_i = TURN_SYM_W'(sym_i_r[2]);
        turn_q = TURN_SYM_W'(sym_q_r[2]);
      end
      2'd1: begin
        turn_i = TURN_SYM_W'(sym_q_r[2]);
        turn_q = -TURN_SYM_W'(sym_i_r[2]);
      end
      2'd2: begin
        turn_i = -TURN_SYM_W'(sym_i_r[2]);
        turn_q = -TURN_SYM_W'(sym_q_r[2]);
      end
      default: begin
        turn_i = -TURN_SYM_W'(sym_q_r[2]);
        turn_q = TURN_SYM_W'(sym_i_r[2]);
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    cos_r <= cos_bank_r[bank_r];
    sin_r <= sin_bank_r[bank_r];
    turn_i_r <= turn_i;
    turn_q_r <= turn_q;
  end

  // products in two parts of the table value, added in the next stage
  function automatic part_t high_part(logic signed [TURN_SYM_W-1:0] sym,
                                      logic [TRIG_HIGH_W-1:0] trig);
    return PART_W'(sym * $signed(trig));
  endfunction

  function automatic part_t low_part(logic signed [TURN_SYM_W-1:0] sym,
                                     logic [TRIG_LOW_W-1:0] trig);
    return PART_W'(sym * $signed({1'b0, trig}));
  endfunction

  always_ff @(posedge i_clk) begin
    ic_high_r <= high_part(turn_i_r, cos_r[TRIG_W-1:TRIG_LOW_W]);
    ic_low_r  <= low_part(turn_i_r, cos_r[TRIG_LOW_W-1:0]);
    qs_high_r <= high_part(turn_q_r, sin_r[TRIG_W-1:TRIG_LOW_W]);
    qs_low_r  <= low_part(turn_q_r, sin_r[TRIG_LOW_W-1:0]);
    qc_high_r <= high_part(turn_q_r, cos_r[TRIG_W-1:TRIG_LOW_W]);
    qc_low_r  <= low_part(turn_q_r, cos_r[TRIG_LOW_W-1:0]);
    is_high_r <= high_part(turn_i_r, sin_r[TRIG_W-1:TRIG_LOW_W]);
    is_low_r  <= low_part(turn_i_r, sin_r[TRIG_LOW_W-1:0]);
  end

  // rotate by minus the angle, two fractional bits kept
  assign rot_i_sum = (ROT_SUM_W'(ic_high_r) <<< TRIG_LOW_W) + ROT_SUM_W'(ic_low_r)
      + (ROT_SUM_W'(qs_high_r) <<< TRIG_LOW_W) + ROT_SUM_W'(qs_low_r) + ROT_HALF;
  assign rot_q_sum = (ROT_SUM_W'(qc_high_r) <<< TRIG_LOW_W) + ROT_SUM_W'(qc_low_r)
      - (ROT_SUM_W'(is_high_r) <<< TRIG_LOW_W) - ROT_SUM_W'(is_low_r) + ROT_HALF;

  // one copy of the result for each group of test phases
  (* keep *)
  always_ff @(posedge i_clk) begin
    for (int copy = 0; copy < COPIES; copy++) begin
      o_rot_i[copy] <= ROT_W'(rot_i_sum >>> ROT_SHIFT);
      o_rot_q[copy] <= ROT_W'(rot_q_sum >>> ROT_SHIFT);
    end
  end

  // lane valid, read by the assertions alone
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  if (2 ** QUARTER_W != QUARTER_TURN) begin : g_check_table
    $error("nc_eq_search_derotate: the quarter-wave table does not match ANGLE_W");
  end

  // the rounded sums fit the rotated width, because |y| stays below 363
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[STAGES-2] |-> (rot_i_sum >>> ROT_SHIFT) == ROT_SUM_W'(ROT_W'(rot_i_sum >>> ROT_SHIFT))
      && (rot_q_sum >>> ROT_SHIFT) == ROT_SUM_W'(ROT_W'(rot_q_sum >>> ROT_SHIFT)))
  else $error("derotated symbol overflows its width");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[3] |-> cos_r >= 0 && sin_r >= 0)
  else $error("quarter-wave table value negative");

endmodule
