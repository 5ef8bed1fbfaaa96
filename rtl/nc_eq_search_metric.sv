module nc_eq_search_metric
  import nc_eq_pkg::*;
  import nc_trig_pkg::*;
#(
    parameter int ROT_W  = SYM_W + ROT_FRAC + 1,
    parameter int THR_W  = GRID_W + 6,
    parameter int LEVELS = 8,
    parameter int COPIES = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,

    input logic signed [COPIES-1:0][ROT_W-1:0] i_rot_i,
    input logic signed [COPIES-1:0][ROT_W-1:0] i_rot_q,

    input logic [LEVELS-1:1][THR_W-1:0] i_thr,
    input logic [LEVELS-1:1]            i_thr_en,
    input logic [LEVELS-1:0][THR_W-1:0] i_point,

    output logic [CAR_PHASES-1:0][METRIC_W-1:0] o_metric
);

  localparam int STAGES = 3;
  localparam int HALF_PHASES = CAR_PHASES / 2;
  localparam int COPY_PHASES = HALF_PHASES / COPIES;
  localparam int LEVEL_W = $clog2(LEVELS);
  localparam int PRODUCT_W = ROT_W + TRIG_W;
  localparam int SUM_W = PRODUCT_W + 1;
  localparam int RAW_DELTA_W = THR_W + 1;
  localparam int DELTA_W = 10;
  localparam int SQUARE_W = 2 * DELTA_W - 3;
  localparam int SQUARE_SUM_W = SQUARE_W + 1;
  localparam int METRIC_SHIFT = 4;

  localparam logic signed [SUM_W-1:0] ROUND_HALF = SUM_W'(1 << (TRIG_FRAC - 1));
  localparam logic signed [RAW_DELTA_W-1:0] DELTA_LIMIT = RAW_DELTA_W'(1 << (DELTA_W - 2));
  localparam logic [METRIC_W-1:0] METRIC_MAX = '1;

  typedef logic signed [ROT_W-1:0] rot_t;
  typedef logic signed [DELTA_W-1:0] delta_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;

  product_t [HALF_PHASES:1] product_ic_r;
  product_t [HALF_PHASES:1] product_qc_r;
  product_t [HALF_PHASES:1] product_is_r;
  product_t [HALF_PHASES:1] product_qs_r;
  rot_t [HALF_PHASES:1] group_i;
  rot_t [HALF_PHASES:1] group_q;
  rot_t rot_i_r;
  rot_t rot_q_r;

  logic [LEVELS-1:1][THR_W-1:0] thr_r;
  logic [LEVELS-1:1] thr_en_r;
  logic [LEVELS-1:0][THR_W-1:0] point_r;

  logic [CAR_PHASES-1:0] test_overflow;
  rot_t [CAR_PHASES-1:0] test_i;
  rot_t [CAR_PHASES-1:0] test_q;
  rot_t [CAR_PHASES-1:0] test_i_r;
  rot_t [CAR_PHASES-1:0] test_q_r;

  rot_t [CAR_PHASES-1:0] held_i_r;
  rot_t [CAR_PHASES-1:0] held_q_r;
  logic [CAR_PHASES-1:0][LEVEL_W-1:0] level_i_r;
  logic [CAR_PHASES-1:0][LEVEL_W-1:0] level_q_r;
  logic [CAR_PHASES-1:0] neg_i_r;
  logic [CAR_PHASES-1:0] neg_q_r;

  delta_t [CAR_PHASES-1:0] delta_i;
  delta_t [CAR_PHASES-1:0] delta_q;
  delta_t [CAR_PHASES-1:0] delta_i_r;
  delta_t [CAR_PHASES-1:0] delta_q_r;

  logic [CAR_PHASES-1:0][METRIC_W-1:0] metric;
  logic [STAGES-1:0] valid_r;

  // slicer edges and points of the beat, one copy per lane
  (* keep *)
  always_ff @(posedge i_clk) begin
    thr_r <= i_thr;
    thr_en_r <= i_thr_en;
    point_r <= i_point;
  end

  // Test phase b turns by 32*b, inside the first quadrant. Phase 32-b has
  // cos and sin swapped, so both take the products of b in the first stage.
  // Each copy of the symbol feeds the products of its own group of phases.
  always_comb begin
    for (int phase = 1; phase <= HALF_PHASES; phase++) begin
      group_i[phase] = i_rot_i[(phase-1)/COPY_PHASES];
      group_q[phase] = i_rot_q[(phase-1)/COPY_PHASES];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int phase = 1; phase <= HALF_PHASES; phase++) begin
      product_ic_r[phase] <= group_i[phase] * $signed(COS_QUARTER[PHASE_STEP*phase]);
      product_qc_r[phase] <= group_q[phase] * $signed(COS_QUARTER[PHASE_STEP*phase]);
      product_is_r[phase] <= group_i[phase] * $signed(SIN_QUARTER[PHASE_STEP*phase]);
      product_qs_r[phase] <= group_q[phase] * $signed(SIN_QUARTER[PHASE_STEP*phase]);
    end
    rot_i_r <= i_rot_i[0];
    rot_q_r <= i_rot_q[0];
  end

  always_comb begin
    test_i[0] = rot_i_r;
    test_q[0] = rot_q_r;
    test_overflow[0] = 1'b0;
    for (int phase = 1; phase < CAR_PHASES; phase++) begin
      logic signed [SUM_W-1:0] sum_i;
      logic signed [SUM_W-1:0] sum_q;

      if (phase <= HALF_PHASES) begin
        sum_i = SUM_W'(product_ic_r[phase]) + SUM_W'(product_qs_r[phase]) + ROUND_HALF;
        sum_q = SUM_W'(product_qc_r[phase]) - SUM_W'(product_is_r[phase]) + ROUND_HALF;
      end else begin
        sum_i = SUM_W'(product_is_r[CAR_PHASES-phase]) + SUM_W'(product_qc_r[CAR_PHASES-phase])
            + ROUND_HALF;
        sum_q = SUM_W'(product_qs_r[CAR_PHASES-phase]) - SUM_W'(product_ic_r[CAR_PHASES-phase])
            + ROUND_HALF;
      end
      test_i[phase] = ROT_W'(sum_i >>> TRIG_FRAC);
      test_q[phase] = ROT_W'(sum_q >>> TRIG_FRAC);
      test_overflow[phase] = (sum_i >>> TRIG_FRAC) != SUM_W'(test_i[phase])
          || (sum_q >>> TRIG_FRAC) != SUM_W'(test_q[phase]);
    end
  end

  always_ff @(posedge i_clk) begin
    test_i_r <= test_i;
    test_q_r <= test_q;
  end

  // slicer levels
  for (genvar phase = 0; phase < CAR_PHASES; phase++) begin : g_slice
    nc_eq_search_slice #(
        .SYM_IN_W(ROT_W),
        .THR_W   (THR_W),
        .LEVELS  (LEVELS)
    ) u_slice (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_valid  (valid_r[1]),
        .i_sym_i  (test_i_r[phase]),
        .i_sym_q  (test_q_r[phase]),
        .i_thr    (thr_r),
        .i_thr_en (thr_en_r),
        .o_level_i(level_i_r[phase]),
        .o_level_q(level_q_r[phase]),
        .o_neg_i  (neg_i_r[phase]),
        .o_neg_q  (neg_q_r[phase])
    );
  end

  always_ff @(posedge i_clk) begin
    held_i_r <= test_i_r;
    held_q_r <= test_q_r;
  end

  // Distance to the point, taken with the sign of the symbol so that no
  // magnitude is needed. Beyond 256 the metric saturates, so clamp there.
  function automatic delta_t distance(rot_t sym, logic neg, logic [THR_W-1:0] point);
    logic signed [RAW_DELTA_W-1:0] diff;

    diff = neg ? RAW_DELTA_W'(sym) + RAW_DELTA_W'(point) : RAW_DELTA_W'(sym) - RAW_DELTA_W'(point);
    if (diff > DELTA_LIMIT) begin
      diff = DELTA_LIMIT;
    end else if (diff < -DELTA_LIMIT) begin
      diff = -DELTA_LIMIT;
    end
    return DELTA_W'(diff);
  endfunction

  always_comb begin
    for (int phase = 0; phase < CAR_PHASES; phase++) begin
      delta_i[phase] = distance(held_i_r[phase], neg_i_r[phase], point_r[level_i_r[phase]]);
      delta_q[phase] = distance(held_q_r[phase], neg_q_r[phase], point_r[level_q_r[phase]]);
    end
  end

  always_ff @(posedge i_clk) begin
    delta_i_r <= delta_i;
    delta_q_r <= delta_q;
  end

  // squared distance in 1/16, saturated to 12 bits
  always_comb begin
    for (int phase = 0; phase < CAR_PHASES; phase++) begin
      logic [SQUARE_W-1:0] square_i;
      logic [SQUARE_W-1:0] square_q;
      logic [SQUARE_SUM_W-1:0] square_sum;

      square_i   = delta_i_r[phase] * delta_i_r[phase];
      square_q   = delta_q_r[phase] * delta_q_r[phase];
      square_sum = SQUARE_SUM_W'(square_i) + SQUARE_SUM_W'(square_q);
      if (square_sum[SQUARE_SUM_W-1-:2] != '0) begin
        metric[phase] = METRIC_MAX;
      end else begin
        metric[phase] = METRIC_W'(square_sum >> METRIC_SHIFT);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_metric <= metric;
  end

  // lane valid, read by the assertions alone
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  // the shared products need the tables symmetric about the eighth turn
  for (genvar phase = 1; phase < HALF_PHASES; phase++) begin : g_check_table
    if (COS_QUARTER[PHASE_STEP*(CAR_PHASES-phase)] != SIN_QUARTER[PHASE_STEP*phase]) begin : g_fail
      $error("nc_eq_search_metric: quarter-wave tables not symmetric at test phase %0d", phase);
    end
  end

  if (COS_QUARTER[0] != 1 << TRIG_FRAC || SIN_QUARTER[0] != 0 || COS_QUARTER[PHASE_STEP*HALF_PHASES]
      != SIN_QUARTER[PHASE_STEP*HALF_PHASES]) begin : g_check_axes
    $error("nc_eq_search_metric: test phases 0 and 16 need cos = 1 and cos = sin");
  end

  if (COPY_PHASES * COPIES != HALF_PHASES) begin : g_check_copies
    $error("nc_eq_search_metric: the copies of the symbol must split the phases evenly");
  end

  if (SQUARE_SUM_W - 2 != METRIC_W + METRIC_SHIFT) begin : g_check_widths
    $error("nc_eq_search_metric: saturation bits do not match the metric width");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[0] |-> test_overflow == '0)
  else $error("test phase symbol overflows its width");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[2] |-> !$isunknown(
      level_i_r
  ) && !$isunknown(
      level_q_r
  ))
  else $error("slicer level unknown for a valid lane");

endmodule
