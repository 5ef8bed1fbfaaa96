module nc_eq_fir_lane
  import nc_eq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // samples of each input polarization, element n meets tap n
    input csym_t    [EQ_POLS-1:0][EQ_TAPS-1:0] i_smp,
    input tap_set_t                            i_taps,

    // valid of the beat in the clamp stage, gates the saturation flags
    input logic i_valid,

    output csym_t [EQ_POLS-1:0] o_sym,
    output logic  [EQ_POLS-1:0] o_sat
);

  // kept as a module of its own in Verilator, which otherwise flattens every lane of the filter
  /* verilator no_inline_module */

  // adder tree after the complex products
  localparam int PAIRS = (EQ_TAPS + 1) / 2;
  localparam int QUADS = PAIRS / 2;
  localparam int HALVES = QUADS / 2;
  localparam int MUL_W = SYM_W + TAP_W;
  localparam int PAIR_W = FIR_PROD_W + 2;
  localparam int QUAD_W = PAIR_W + 1;
  localparam int HALF_W = QUAD_W + 1;
  localparam int ROUND_BIAS = 1 << (TAP_FRAC - 1);
  localparam int SYM_MAX = (1 << (SYM_W - 1)) - 1;
  localparam int SYM_MIN = -(1 << (SYM_W - 1));

  // The 30 products and the bias stay below 2^23, so the total is no wider than a half.
  localparam int TOTAL_W = FIR_SUM_W;
  localparam int ROUNDED_W = TOTAL_W - TAP_FRAC;

  // largest product component, (-512)(-256) twice
  localparam int PROD_MAX = 1 << (MUL_W - 1);
  localparam int TOTAL_MAX = 2 * EQ_TAPS * PROD_MAX + ROUND_BIAS;

  // 15 taps in eight pairs, the last pair filled with the rounding bias
  if (PAIRS != 8 || 2 * PAIRS != EQ_TAPS + 1) begin : g_check_tree
    $error("nc_eq_fir_lane: the adder tree takes 15 taps and a bias in 8 + 4 + 2 + 1 terms");
  end

  if (TOTAL_MAX >= 1 << (TOTAL_W - 1)) begin : g_check_total
    $error("nc_eq_fir_lane: the filter sum can exceed FIR_SUM_W bits");
  end

  // complex products of each filter and tap
  logic signed [FIR_PROD_W-1:0] prod_re_nxt[EQ_FILTERS][EQ_TAPS];
  logic signed [FIR_PROD_W-1:0] prod_im_nxt[EQ_FILTERS][EQ_TAPS];
  logic signed [FIR_PROD_W-1:0] prod_re_r[EQ_FILTERS][EQ_TAPS];
  logic signed [FIR_PROD_W-1:0] prod_im_r[EQ_FILTERS][EQ_TAPS];

  // sums per output polarization, in-phase and quadrature
  logic signed [PAIR_W-1:0] pair_re_nxt[EQ_POLS][PAIRS];
  logic signed [PAIR_W-1:0] pair_im_nxt[EQ_POLS][PAIRS];
  logic signed [PAIR_W-1:0] pair_re_r[EQ_POLS][PAIRS];
  logic signed [PAIR_W-1:0] pair_im_r[EQ_POLS][PAIRS];
  logic signed [QUAD_W-1:0] quad_re_r[EQ_POLS][QUADS];
  logic signed [QUAD_W-1:0] quad_im_r[EQ_POLS][QUADS];
  logic signed [HALF_W-1:0] half_re_r[EQ_POLS][HALVES];
  logic signed [HALF_W-1:0] half_im_r[EQ_POLS][HALVES];
  logic signed [TOTAL_W-1:0] total_re_r[EQ_POLS];
  logic signed [TOTAL_W-1:0] total_im_r[EQ_POLS];

  // round and clamp
  logic signed [ROUNDED_W-1:0] rounded_re[EQ_POLS];
  logic signed [ROUNDED_W-1:0] rounded_im[EQ_POLS];
  logic [EQ_POLS-1:0] clamp_re;
  logic [EQ_POLS-1:0] clamp_im;
  csym_t [EQ_POLS-1:0] sym_nxt;
  csym_t [EQ_POLS-1:0] sym_r;
  logic [EQ_POLS-1:0] sat_r;
  csym_t [EQ_POLS-1:0] out_sym_r;
  logic [EQ_POLS-1:0] out_sat_r;

  function automatic logic signed [MUL_W-1:0] mul(tap_t tap, logic [SYM_W-1:0] smp);
    return MUL_W'(tap) * MUL_W'($signed(smp));
  endfunction

  function automatic logic [SYM_W-1:0] clamp_sym(logic signed [ROUNDED_W-1:0] value);
    logic [SYM_W-1:0] clamped;

    if (value > ROUNDED_W'(SYM_MAX)) begin
      clamped = SYM_W'(SYM_MAX);
    end else if (value < ROUNDED_W'(SYM_MIN)) begin
      clamped = SYM_W'(SYM_MIN);
    end else begin
      clamped = value[SYM_W-1:0];
    end
    return clamped;
  endfunction

  // products: (tr*sr - ti*si) + j(tr*si + ti*sr), a bit wider than either term
  always_comb begin
    for (int f = 0; f < EQ_FILTERS; f++) begin
      for (int n = 0; n < EQ_TAPS; n++) begin
        prod_re_nxt[f][n] = FIR_PROD_W'(mul(i_taps[f][n].re, i_smp[f%EQ_POLS][n].re)) -
            FIR_PROD_W'(mul(i_taps[f][n].im, i_smp[f%EQ_POLS][n].im));
        prod_im_nxt[f][n] = FIR_PROD_W'(mul(i_taps[f][n].re, i_smp[f%EQ_POLS][n].im)) +
            FIR_PROD_W'(mul(i_taps[f][n].im, i_smp[f%EQ_POLS][n].re));
      end
    end
  end

  // both filters of an output and two taps per term, the bias beside the last tap
  always_comb begin
    for (int a = 0; a < EQ_POLS; a++) begin
      for (int k = 0; k < PAIRS; k++) begin
        pair_re_nxt[a][k] = PAIR_W'(prod_re_r[2*a][2*k]) + PAIR_W'(prod_re_r[2*a+1][2*k]);
        pair_im_nxt[a][k] = PAIR_W'(prod_im_r[2*a][2*k]) + PAIR_W'(prod_im_r[2*a+1][2*k]);
        if (2 * k + 1 < EQ_TAPS) begin
          pair_re_nxt[a][k] += PAIR_W'(prod_re_r[2*a][2*k+1]) + PAIR_W'(prod_re_r[2*a+1][2*k+1]);
          pair_im_nxt[a][k] += PAIR_W'(prod_im_r[2*a][2*k+1]) + PAIR_W'(prod_im_r[2*a+1][2*k+1]);
        end else begin
          pair_re_nxt[a][k] += PAIR_W'(ROUND_BIAS);
          pair_im_nxt[a][k] += PAIR_W'(ROUND_BIAS);
        end
      end
    end
  end

  // rounded sum s >> 8, clamped to the symbol range
  always_comb begin
    for (int a = 0; a < EQ_POLS; a++) begin
      rounded_re[a] = ROUNDED_W'(total_re_r[a] >>> TAP_FRAC);
      rounded_im[a] = ROUNDED_W'(total_im_r[a] >>> TAP_FRAC);
      clamp_re[a]   = rounded_re[a] > ROUNDED_W'(SYM_MAX) || rounded_re[a] < ROUNDED_W'(SYM_MIN);
      clamp_im[a]   = rounded_im[a] > ROUNDED_W'(SYM_MAX) || rounded_im[a] < ROUNDED_W'(SYM_MIN);
      sym_nxt[a].re = clamp_sym(rounded_re[a]);
      sym_nxt[a].im = clamp_sym(rounded_im[a]);
    end
  end

  always_ff @(posedge i_clk) begin
    prod_re_r <= prod_re_nxt;
    prod_im_r <= prod_im_nxt;
    pair_re_r <= pair_re_nxt;
    pair_im_r <= pair_im_nxt;

    for (int a = 0; a < EQ_POLS; a++) begin
      for (int k = 0; k < QUADS; k++) begin
        quad_re_r[a][k] <= QUAD_W'(pair_re_r[a][2*k]) + QUAD_W'(pair_re_r[a][2*k+1]);
        quad_im_r[a][k] <= QUAD_W'(pair_im_r[a][2*k]) + QUAD_W'(pair_im_r[a][2*k+1]);
      end
      for (int k = 0; k < HALVES; k++) begin
        half_re_r[a][k] <= HALF_W'(quad_re_r[a][2*k]) + HALF_W'(quad_re_r[a][2*k+1]);
        half_im_r[a][k] <= HALF_W'(quad_im_r[a][2*k]) + HALF_W'(quad_im_r[a][2*k+1]);
      end
      total_re_r[a] <= half_re_r[a][0] + half_re_r[a][1];
      total_im_r[a] <= half_im_r[a][0] + half_im_r[a][1];
    end

    sym_r <= sym_nxt;
    sat_r <= clamp_re | clamp_im;
    out_sym_r <= sym_r;
  end

  // saturation flags of valid beats only
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_sat_r <= '0;
    end else begin
      out_sat_r <= sat_r & {EQ_POLS{i_valid}};
    end
  end

  assign o_sym = out_sym_r;
  assign o_sat = out_sat_r;

  // a clamped symbol sits on a limit of the range
  for (genvar a = 0; a < EQ_POLS; a++) begin : g_check_pol
    a_sat_on_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sat[a] |->
        o_sym[a].re == sym_t'(SYM_MAX) || o_sym[a].re == sym_t'(SYM_MIN) ||
        o_sym[a].im == sym_t'(SYM_MAX) || o_sym[a].im == sym_t'(SYM_MIN))
    else $error("output %0d flagged as clamped inside the symbol range", a);

    a_clamp_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(
        {sym_r[a], sat_r[a]}
    ))
    else $error("output %0d unknown in the clamp stage of a valid beat", a);
  end

endmodule
