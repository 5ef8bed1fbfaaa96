module nc_cd_fft_stage
  import nc_cd_pkg::*;
  import nc_cd_twiddle_pkg::*;
#(
    parameter bit INVERSE = 1'b0,
    parameter int COLUMN  = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                    i_valid,
    input logic                    i_sat,
    input cd_cplx_t [CD_FFT_N-1:0] i_data,

    output logic                    o_valid,
    output logic                    o_sat,
    output cd_cplx_t [CD_FFT_N-1:0] o_data
);

  localparam int SPAN = CD_FFT_N >> (COLUMN + 1);
  localparam bit HALVES = ((COLUMN % 2) == 1) != INVERSE;
  localparam bit MULTIPLIES = cd_column_multiplies(COLUMN);
  localparam int LATENCY = MULTIPLIES ? 3 : 1;
  localparam int QUARTER_EXP = CD_FFT_N / 4;
  localparam int TABLE_STEP = CD_TW_N / CD_FFT_N;

  // the butterfly sum after a trivial twiddle and the rounded product share one width
  localparam int SUM_W = CD_FFT_W + 2;
  localparam int ROUNDED_W = CD_TW_PROD_W - CD_TW_FRAC;
  localparam int WIDE_W = (SUM_W > ROUNDED_W) ? SUM_W : ROUNDED_W;
  localparam int WORD_MAX = (1 << (CD_FFT_W - 1)) - 1;
  localparam int WORD_MIN = -(1 << (CD_FFT_W - 1));

  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef logic signed [CD_TW_PROD_W-1:0] product_t;

  localparam product_t ROUND_HALF = product_t'(1 << (CD_TW_FRAC - 1));

  if (COLUMN < 0 || COLUMN >= CD_FFT_L) begin : g_check_column
    $error("nc_cd_fft_stage: COLUMN must lie in 0 .. CD_FFT_L-1");
  end

  if (CD_TW_N % CD_FFT_N != 0) begin : g_check_table
    $error("nc_cd_fft_stage: the twiddle table must hold W_N for this transform size");
  end

  function automatic logic word_clamps(wide_t value);
    return value > wide_t'(WORD_MAX) || value < wide_t'(WORD_MIN);
  endfunction

  function automatic cd_word_t clamp_word(wide_t value);
    cd_word_t word;
    if (value > wide_t'(WORD_MAX)) begin
      word = cd_word_t'(WORD_MAX);
    end else if (value < wide_t'(WORD_MIN)) begin
      word = cd_word_t'(WORD_MIN);
    end else begin
      word = cd_word_t'(value);
    end
    return word;
  endfunction

  cd_cplx_t [CD_FFT_N-1:0] butterfly;
  logic [CD_FFT_N-1:0] butterfly_clamped;
  logic butterfly_sat;
  logic rotate_sat;

  logic [LATENCY:1] valid_r;
  logic [LATENCY:1] valid_nxt;
  logic [LATENCY:1] sat_r;
  logic [LATENCY:1] sat_nxt;

  // butterflies with their trivial twiddle and scaling
  for (genvar p = 0; p < CD_FFT_N; p++) begin : g_butterfly
    localparam int TOP = p & ~SPAN;
    localparam int BOTTOM = p | SPAN;
    localparam bit DIFFERENCE = (p & SPAN) != 0;
    localparam int QUARTERS = cd_twiddle_exp(COLUMN, p) / QUARTER_EXP;

    // the inverse turns by (+j)^q, which is (-j)^(4-q)
    localparam int TURNS = INVERSE ? (4 - QUARTERS) % 4 : QUARTERS;

    wide_t sum_re;
    wide_t sum_im;
    wide_t turned_re;
    wide_t turned_im;
    wide_t scaled_re;
    wide_t scaled_im;

    if (DIFFERENCE) begin : g_difference
      assign sum_re = wide_t'(i_data[TOP].re) - wide_t'(i_data[BOTTOM].re);
      assign sum_im = wide_t'(i_data[TOP].im) - wide_t'(i_data[BOTTOM].im);
    end else begin : g_sum
      assign sum_re = wide_t'(i_data[TOP].re) + wide_t'(i_data[BOTTOM].re);
      assign sum_im = wide_t'(i_data[TOP].im) + wide_t'(i_data[BOTTOM].im);
    end

    // times (-j)^TURNS
    always_comb begin
      case (TURNS)
        1: begin
          turned_re = sum_im;
          turned_im = -sum_re;
        end
        2: begin
          turned_re = -sum_re;
          turned_im = -sum_im;
        end
        3: begin
          turned_re = -sum_im;
          turned_im = sum_re;
        end
        default: begin
          turned_re = sum_re;
          turned_im = sum_im;
        end
      endcase
    end

    if (HALVES) begin : g_halve
      assign scaled_re = (turned_re + wide_t'(1)) >>> 1;
      assign scaled_im = (turned_im + wide_t'(1)) >>> 1;
    end else begin : g_keep
      assign scaled_re = turned_re;
      assign scaled_im = turned_im;
    end

    assign butterfly[p].re = clamp_word(scaled_re);
    assign butterfly[p].im = clamp_word(scaled_im);
    assign butterfly_clamped[p] = word_clamps(scaled_re) || word_clamps(scaled_im);
  end

  // valid and saturation flag through the column
  assign butterfly_sat = i_valid && (i_sat || (|butterfly_clamped));

  always_comb begin
    valid_nxt = LATENCY'({valid_r, i_valid});
    sat_nxt = LATENCY'({sat_r, butterfly_sat});
    sat_nxt[LATENCY] = sat_nxt[LATENCY] || rotate_sat;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      sat_r   <= '0;
    end else begin
      valid_r <= valid_nxt;
      sat_r   <= sat_nxt;
    end
  end

  assign o_valid = valid_r[LATENCY];
  assign o_sat   = sat_r[LATENCY];

  // Constant twiddle multiplies. The products and the rounding constant are
  // summed in the product stage, so the last stage holds only the shift, the
  // clamp and the column's saturation flag.
  if (MULTIPLIES) begin : g_multiply
    cd_cplx_t [CD_FFT_N-1:0] butterfly_r;
    logic [CD_FFT_N-1:0] rotate_clamped;

    assign rotate_sat = valid_r[LATENCY-1] && (|rotate_clamped);

    always_ff @(posedge i_clk) begin
      butterfly_r <= butterfly;
    end

    for (genvar p = 0; p < CD_FFT_N; p++) begin : g_position
      localparam int RESIDUE = cd_twiddle_exp(COLUMN, p) % QUARTER_EXP;

      if (RESIDUE != 0) begin : g_rotate
        localparam product_t COS = product_t'(CD_TW_COS[RESIDUE*TABLE_STEP]);
        localparam product_t SIN = product_t'(CD_TW_SIN[RESIDUE*TABLE_STEP]);

        product_t x;
        product_t y;
        product_t product_re;
        product_t product_im;
        product_t product_re_r;
        product_t product_im_r;
        wide_t rounded_re;
        wide_t rounded_im;

        assign x = product_t'(butterfly_r[p].re);
        assign y = product_t'(butterfly_r[p].im);

        // forward times C - jD, inverse times C + jD
        if (INVERSE) begin : g_inverse
          assign product_re = x * COS - y * SIN + ROUND_HALF;
          assign product_im = y * COS + x * SIN + ROUND_HALF;
        end else begin : g_forward
          assign product_re = x * COS + y * SIN + ROUND_HALF;
          assign product_im = y * COS - x * SIN + ROUND_HALF;
        end

        always_ff @(posedge i_clk) begin
          product_re_r <= product_re;
          product_im_r <= product_im;
        end

        assign rounded_re = wide_t'(product_re_r >>> CD_TW_FRAC);
        assign rounded_im = wide_t'(product_im_r >>> CD_TW_FRAC);
        assign rotate_clamped[p] = word_clamps(rounded_re) || word_clamps(rounded_im);

        always_ff @(posedge i_clk) begin
          o_data[p].re <= clamp_word(rounded_re);
          o_data[p].im <= clamp_word(rounded_im);
        end
      end else begin : g_pass
        cd_cplx_t delay_r;

        always_ff @(posedge i_clk) begin
          delay_r   <= butterfly_r[p];
          o_data[p] <= delay_r;
        end

        assign rotate_clamped[p] = 1'b0;
      end
    end
  end else begin : g_direct
    always_ff @(posedge i_clk) begin
      o_data <= butterfly;
    end

    assign rotate_sat = 1'b0;
  end

`ifndef SYNTHESIS
  // A frame offered in a reset cycle is dropped, and the look back counts it so
  // whether or not the reset edge disables the attempt.
  a_valid_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |-> ##LATENCY o_valid == $past(
      i_valid && i_rst_n, LATENCY
  ))
  else $error("valid does not pass column %0d in %0d cycles", COLUMN, LATENCY);

  a_sat_with_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sat |-> o_valid)
  else $error("column %0d: saturation flag without a valid frame", COLUMN);
`endif

endmodule
