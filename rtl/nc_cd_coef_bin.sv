module nc_cd_coef_bin
  import nc_cd_pkg::*;
(
    input logic i_clk,

    // select stage
    input logic           i_bank,
    input cd_coef_t [1:0] i_coefs,
    input cd_cplx_t       i_bin,

    // three cycles later
    output cd_cplx_t o_bin,
    output logic     o_sat
);

  localparam int PROD_W = CD_FFT_W + CD_COEF_W;
  localparam int SUM_W = CD_COEF_PROD_W;
  localparam int SHIFTED_W = SUM_W - CD_COEF_FRAC;
  localparam int WORD_MAX = (1 << (CD_FFT_W - 1)) - 1;
  localparam int WORD_MIN = -(1 << (CD_FFT_W - 1));

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [SHIFTED_W-1:0] shifted_t;

  localparam sum_t HALF = sum_t'(1 << (CD_COEF_FRAC - 1));

  if (SUM_W != PROD_W + 1 || SHIFTED_W <= CD_FFT_W) begin : g_check_widths
    $error("nc_cd_coef_bin: the sum of two products must hold the rounding and the clamp");
  end

  cd_coef_t coef_r;
  cd_cplx_t bin_r;
  prod_t    re_re_r;
  prod_t    im_im_r;
  prod_t    re_im_r;
  prod_t    im_re_r;
  sum_t     sum_re;
  sum_t     sum_im;
  shifted_t shifted_re;
  shifted_t shifted_im;
  cd_cplx_t bin_out_r;
  logic     sat_r;

  function automatic logic overflows(shifted_t value);
    return value > shifted_t'(WORD_MAX) || value < shifted_t'(WORD_MIN);
  endfunction

  function automatic cd_word_t saturate(shifted_t value);
    cd_word_t word;

    if (value > shifted_t'(WORD_MAX)) begin
      word = cd_word_t'(WORD_MAX);
    end else if (value < shifted_t'(WORD_MIN)) begin
      word = cd_word_t'(WORD_MIN);
    end else begin
      word = cd_word_t'(value);
    end
    return word;
  endfunction

  // coefficient select
  always_ff @(posedge i_clk) begin
    coef_r <= i_coefs[i_bank];
    bin_r  <= i_bin;
  end

  // products
  always_ff @(posedge i_clk) begin
    re_re_r <= PROD_W'(bin_r.re) * PROD_W'(coef_r.re);
    im_im_r <= PROD_W'(bin_r.im) * PROD_W'(coef_r.im);
    re_im_r <= PROD_W'(bin_r.re) * PROD_W'(coef_r.im);
    im_re_r <= PROD_W'(bin_r.im) * PROD_W'(coef_r.re);
  end

  // sums, rounding and saturation
  assign sum_re = SUM_W'(re_re_r) - SUM_W'(im_im_r) + HALF;
  assign sum_im = SUM_W'(re_im_r) + SUM_W'(im_re_r) + HALF;
  assign shifted_re = SHIFTED_W'(sum_re >>> CD_COEF_FRAC);
  assign shifted_im = SHIFTED_W'(sum_im >>> CD_COEF_FRAC);

  always_ff @(posedge i_clk) begin
    bin_out_r.re <= saturate(shifted_re);
    bin_out_r.im <= saturate(shifted_im);
    sat_r        <= overflows(shifted_re) || overflows(shifted_im);
  end

  assign o_bin = bin_out_r;
  assign o_sat = sat_r;

endmodule
