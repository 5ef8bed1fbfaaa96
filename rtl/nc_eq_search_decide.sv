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
  localparam int BANKS = 4;
  localparam int BANK_W = QUARTER_W - $clog2(BANKS);
  localparam int ANGLE_PROD_W = FREQ_W + REL_W;
  localparam int PHASE_SHIFT = FREQ_ANGLE_SHIFT + $clog2(PHASE_STEP);
  localparam int TRIG_LOW_W = TRIG_W / 2;
  localparam int TRIG_HIGH_W = TRIG_W - TRIG_LOW_W;
  localparam int PART_W = ROT_W + TRIG_HIGH_W + 1;
  localparam int TEST_PROD_W = ROT_W + TRIG_W;
  localparam int TEST_SUM_W = TEST_PROD_W + 2;
  localparam int SCALE_W = GRID_W + TRIG_W + 1;
  localparam int ODD_W = LEVEL_W + 1;
  localparam int DD_PROD_W = SCALE_W + ODD_W;
  localparam int DD_SUM_W = DD_PROD_W + 1;
  localparam int DD_SHIFT = TRIG_FRAC - DD_FRAC;

  localparam logic signed [ANGLE_PROD_W-1:0] OFFSET = ANGLE_PROD_W'(LANE_OFFSET);
  localparam logic signed [ANGLE_PROD_W-1:0] ANGLE_HALF = ANGLE_PROD_W'(1 << (FREQ_ANGLE_SHIFT - 1));
  localparam logic signed [TEST_SUM_W-1:0] TEST_HALF = TEST_SUM_W'(1 << (TRIG_FRAC - 1));
  localparam logic signed [DD_SUM_W-1:0] DD_HALF = DD_SUM_W'(1 << (DD_SHIFT - 1));

  typedef logic signed [PART_W-1:0] part_t;
  typedef logic [TRIG_W-1:0] trig_t;

  logic        [       FREQ_W-1:0]             freq_r;
  logic        [       GRID_W-1:0]             grid_r;
  logic        [       LEVELS-1:1][ THR_W-1:0] thr_r;
  logic        [       LEVELS-1:1]             thr_en_r;

  logic signed [ ANGLE_PROD_W-1:0]             freq_wide;
  logic signed [ ANGLE_PROD_W-1:0]             phase_wide;
  logic signed [ ANGLE_PROD_W-1:0]             angle_full;
  logic        [      ANGLE_W-1:0]             angle_nxt;
  logic        [ ANGLE_W-1:BANK_W]             angle_high_r;
  logic        [        BANKS-1:0][BANK_W-1:0] index_r;
  logic signed [       TRIG_W-1:0]             test_cos_r;
  logic signed [       TRIG_W-1:0]             test_sin_r;
  logic signed [        ROT_W-1:0]             rot_i_r;
  logic signed [        ROT_W-1:0]             rot_q_r;

  part_t                                       ic_high_r;
  part_t                                       ic_low_r;
  part_t                                       qs_high_r;
  part_t                                       qs_low_r;
  part_t                                       qc_high_r;
  part_t                                       qc_low_r;
  part_t                                       is_high_r;
  part_t                                       is_low_r;
  logic        [              1:0]             quadrant_r;
  logic        [$clog2(BANKS)-1:0]             bank_r;
  trig_t       [        BANKS-1:0]             cos_bank_r;
  trig_t       [        BANKS-1:0]             sin_bank_r;

  logic signed [   TEST_SUM_W-1:0]             test_i_sum;
  logic signed [   TEST_SUM_W-1:0]             test_q_sum;
  logic signed [        ROT_W-1:0]             test_i_r;
  logic signed [        ROT_W-1:0]             test_q_r;
  logic signed [       TRIG_W-1:0]             cos_quarter;
  logic signed [       TRIG_W-1:0]             sin_quarter;
  logic signed [       TRIG_W-1:0]             cos_nxt;
  logic signed [       TRIG_W-1:0]             sin_nxt;
  logic signed [       TRIG_W-1:0]             cos_r;
  logic signed [       TRIG_W-1:0]             sin_r;

  logic        [      LEVEL_W-1:0]             level_i_r;
  logic        [      LEVEL_W-1:0]             level_q_r;
  logic                                        neg_i_r;
  logic                                        neg_q_r;
  logic signed [      SCALE_W-1:0]             grid_cos_r;
  logic signed [      SCALE_W-1:0]             grid_sin_r;

  logic signed [    DD_PROD_W-1:0]             dec_i_cos_r;
  logic signed [    DD_PROD_W-1:0]             dec_q_sin_r;
  logic signed [    DD_PROD_W-1:0]             dec_i_sin_r;
  logic signed [    DD_PROD_W-1:0]             dec_q_cos_r;
  logic                                        dec_neg_i_r;
  logic                                        dec_neg_q_r;
  logic signed [     DD_SUM_W-1:0]             dd_i_sum;
  logic signed [     DD_SUM_W-1:0]             dd_q_sum;

  logic        [       STAGES-1:0]             valid_r;

  // F, grid step and slicer edges of the beat, one copy per lane
  (* keep *)
  always_ff @(posedge i_clk) begin
    freq_r <= i_freq;
    grid_r <= i_grid;
    thr_r <= i_thr;
    thr_en_r <= i_thr_en;
  end

  // Carrier index of the winner, 32*bw + rnd(offset*F, 6) mod 4096. Adding
  // bw*32 ahead of the rounding shift is exact, because it is a multiple of 64 there.
  assign freq_wide  = ANGLE_PROD_W'($signed(freq_r));
  assign phase_wide = ANGLE_PROD_W'(i_index) << PHASE_SHIFT;
  assign angle_full = freq_wide * OFFSET + ANGLE_HALF + phase_wide;
  assign angle_nxt  = ANGLE_W'(angle_full >>> FREQ_ANGLE_SHIFT);

  always_ff @(posedge i_clk) begin
    angle_high_r <= angle_nxt[ANGLE_W-1:BANK_W];
    test_cos_r <= COS_QUARTER[QUARTER_W'(PHASE_STEP*i_index)];
    test_sin_r <= SIN_QUARTER[QUARTER_W'(PHASE_STEP*i_index)];
    rot_i_r <= i_rot_i;
    rot_q_r <= i_rot_q;
  end

  // one copy of the table index for each bank, to spread its load
  (* keep *)
  always_ff @(posedge i_clk) begin
    for (int bank = 0; bank < BANKS; bank++) begin
      index_r[bank] <= angle_nxt[BANK_W-1:0];
    end
  end

  // products in two parts of the table value, added in the next stage
  function automatic part_t high_part(logic signed [ROT_W-1:0] sym, logic [TRIG_HIGH_W-1:0] trig);
    return PART_W'(sym * $signed(trig));
  endfunction

  function automatic part_t low_part(logic signed [ROT_W-1:0] sym, logic [TRIG_LOW_W-1:0] trig);
    return PART_W'(sym * $signed({1'b0, trig}));
  endfunction

  // symbol at the winning phase, and the table banks of the carrier
  always_ff @(posedge i_clk) begin
    ic_high_r <= high_part(rot_i_r, test_cos_r[TRIG_W-1:TRIG_LOW_W]);
    ic_low_r <= low_part(rot_i_r, test_cos_r[TRIG_LOW_W-1:0]);
    qs_high_r <= high_part(rot_q_r, test_sin_r[TRIG_W-1:TRIG_LOW_W]);
    qs_low_r <= low_part(rot_q_r, test_sin_r[TRIG_LOW_W-1:0]);
    qc_high_r <= high_part(rot_q_r, test_cos_r[TRIG_W-1:TRIG_LOW_W]);
    qc_low_r <= low_part(rot_q_r, test_cos_r[TRIG_LOW_W-1:0]);
    is_high_r <= high_part(rot_i_r, test_sin_r[TRIG_W-1:TRIG_LOW_W]);
    is_low_r <= low_part(rot_i_r, test_sin_r[TRIG_LOW_W-1:0]);
    quadrant_r <= angle_high_r[ANGLE_W-1-:2];
    bank_r <= angle_high_r[QUARTER_W-1:BANK_W];
    for (int bank = 0; bank < BANKS; bank++) begin
      cos_bank_r[bank] <= COS_QUARTER[{$clog2(BANKS)'(bank), index_r[bank]}];
      sin_bank_r[bank] <= SIN_QUARTER[{$clog2(BANKS)'(bank), index_r[bank]}];
    end
  end

  assign test_i_sum = (TEST_SUM_W'(ic_high_r) <<< TRIG_LOW_W) + TEST_SUM_W'(ic_low_r)
      + (TEST_SUM_W'(qs_high_r) <<< TRIG_LOW_W) + TEST_SUM_W'(qs_low_r) + TEST_HALF;
  assign test_q_sum = (TEST_SUM_W'(qc_high_r) <<< TRIG_LOW_W) + TEST_SUM_W'(qc_low_r)
      - (TEST_SUM_W'(is_high_r) <<< TRIG_LOW_W) - TEST_SUM_W'(is_low_r) + TEST_HALF;

  assign cos_quarter = cos_bank_r[bank_r];
  assign sin_quarter = sin_bank_r[bank_r];

  always_comb begin
    case (quadrant_r)
      2'd0: begin
        cos_nxt = cos_quarter;
        sin_nxt = sin_quarter;
      end
      2'd1: begin
        cos_nxt = -sin_quarter;
        sin_nxt = cos_quarter;
      end
      2'd2: begin
        cos_nxt = -cos_quarter;
        sin_nxt = -sin_quarter;
      end
      default: begin
        cos_nxt = sin_quarter;
        sin_nxt = -cos_quarter;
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
      .i_thr    (thr_r),
      .i_thr_en (thr_en_r),
      .o_level_i(level_i_r),
      .o_level_q(level_q_r),
      .o_neg_i  (neg_i_r),
      .o_neg_q  (neg_q_r)
  );

  // The decision is (2m+1)*G with a sign, so G scales the carrier while the
  // slicer runs, and the level then picks a small odd multiple of it. The
  // sign is applied in the final sum.
  always_ff @(posedge i_clk) begin
    grid_cos_r <= SCALE_W'($signed({1'b0, grid_r})) * SCALE_W'(cos_r);
    grid_sin_r <= SCALE_W'($signed({1'b0, grid_r})) * SCALE_W'(sin_r);
  end

  function automatic logic signed [DD_PROD_W-1:0] odd_times(logic [LEVEL_W-1:0] level,
                                                            logic signed [SCALE_W-1:0] scale);
    return DD_PROD_W'($signed({1'b0, level, 1'b1})) * DD_PROD_W'(scale);
  endfunction

  always_ff @(posedge i_clk) begin
    dec_i_cos_r <= odd_times(level_i_r, grid_cos_r);
    dec_q_sin_r <= odd_times(level_q_r, grid_sin_r);
    dec_i_sin_r <= odd_times(level_i_r, grid_sin_r);
    dec_q_cos_r <= odd_times(level_q_r, grid_cos_r);
    dec_neg_i_r <= neg_i_r;
    dec_neg_q_r <= neg_q_r;
  end

  function automatic logic signed [DD_SUM_W-1:0] signed_term(logic signed [DD_PROD_W-1:0] product,
                                                             logic neg);
    return neg ? -DD_SUM_W'(product) : DD_SUM_W'(product);
  endfunction

  // turn the decision by the carrier, four fractional bits kept
  assign dd_i_sum = signed_term(
      dec_i_cos_r, dec_neg_i_r
  ) - signed_term(
      dec_q_sin_r, dec_neg_q_r
  ) + DD_HALF;
  assign dd_q_sum = signed_term(
      dec_i_sin_r, dec_neg_i_r
  ) + signed_term(
      dec_q_cos_r, dec_neg_q_r
  ) + DD_HALF;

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
