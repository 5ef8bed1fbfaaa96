package nc_cd_pkg;

  // datapath size
`ifdef NC_LANES
  localparam int CD_LANES = `NC_LANES;
`else
  localparam int CD_LANES = 128;
`endif
  localparam int CD_SAMPLES = 2 * CD_LANES;
  localparam int CD_FFT_N = 2 * CD_SAMPLES;
  localparam int CD_FFT_L = $clog2(CD_FFT_N);
  localparam int CD_BIN_W = CD_FFT_L;
  localparam int CD_REF_DELAY = CD_FFT_N / 4;
  localparam int CD_POLS = 2;

  // number formats
  localparam int CD_SMP_W = 9;
  localparam int CD_FFT_W = 14;
  localparam int CD_IN_SHIFT = 3;
  localparam int CD_OUT_SHIFT = CD_IN_SHIFT;
  localparam int CD_TW_W = 12;
  localparam int CD_TW_FRAC = 11;
  localparam int CD_TW_PROD_W = CD_FFT_W + CD_TW_W + 1;
  localparam int CD_COEF_W = 10;
  localparam int CD_COEF_FRAC = 8;
  localparam int CD_COEF_PROD_W = CD_FFT_W + CD_COEF_W + 1;
  localparam int CD_EPOCH_W = 8;
  localparam int CD_CNT_W = 32;

  // twiddle table of the largest transform, W_512^r for r in the first quadrant
  localparam int CD_TW_N = 512;
  localparam int CD_TW_QUARTER = CD_TW_N / 4;

  // saturation places, in pipeline order
  typedef enum logic [1:0] {
    PLACE_FWD = 2'd0,
    PLACE_MUL = 2'd1,
    PLACE_INV = 2'd2,
    PLACE_OUT = 2'd3
  } cd_place_e;
  localparam int CD_PLACES = 4;

  typedef logic signed [CD_SMP_W-1:0] cd_smp_t;
  typedef logic signed [CD_FFT_W-1:0] cd_word_t;
  typedef logic signed [CD_COEF_W-1:0] cd_coef_part_t;

  typedef struct packed {
    cd_word_t re;
    cd_word_t im;
  } cd_cplx_t;

  typedef struct packed {
    cd_coef_part_t re;
    cd_coef_part_t im;
  } cd_coef_t;

  typedef cd_coef_t [CD_FFT_N-1:0] cd_coef_set_t;

  // frame tag, carried from entry to the output
  typedef struct packed {
    logic                  bank;
    logic [CD_EPOCH_W-1:0] epoch;
  } cd_tag_t;

  // The flow graph has CD_FFT_L radix-2 columns in groups of three (radix 8),
  // and the last group is smaller when CD_FFT_L is not a multiple of three.
  // Exponents are in units of W_N = exp(-j*2*pi/N) at output position p.
  function automatic int cd_bitrev(input int value, input int bits);
    int result;
    result = 0;
    for (int bit_index = 0; bit_index < bits; bit_index++) begin
      result = (result << 1) | ((value >> bit_index) & 1);
    end
    return result;
  endfunction

  function automatic int cd_twiddle_exp(input int column, input int position);
    int group;
    int sub;
    int radix_bits;
    int span_m;
    int offset;
    int n_hi;
    int n_lo;
    int result;
    group = column / 3;
    sub = column % 3;
    span_m = CD_FFT_N >> (3 * group);
    radix_bits = (CD_FFT_L - 3 * group < 3) ? CD_FFT_L - 3 * group : 3;
    offset = position % span_m;
    n_hi = offset / (span_m >> radix_bits);
    n_lo = offset % (span_m >> radix_bits);
    result = 0;
    if (sub == radix_bits - 1) begin
      result = (n_lo * cd_bitrev(n_hi, radix_bits) * (CD_FFT_N / span_m)) % CD_FFT_N;
    end else if (((n_hi >> (radix_bits - 1 - sub)) & 1) == 1) begin
      result = (n_hi % (1 << (radix_bits - 1 - sub))) * (1 << sub) * (CD_FFT_N >> radix_bits);
    end
    return result;
  endfunction

  function automatic bit cd_column_multiplies(input int column);
    bit result;
    result = 1'b0;
    for (int position = 0; position < CD_FFT_N; position++) begin
      if (cd_twiddle_exp(column, position) % (CD_FFT_N / 4) != 0) begin
        result = 1'b1;
      end
    end
    return result;
  endfunction

  // one stage per butterfly column, two more per column with a multiply
  function automatic int cd_fft_latency();
    int result;
    result = 0;
    for (int column = 0; column < CD_FFT_L; column++) begin
      result += cd_column_multiplies(column) ? 3 : 1;
    end
    return result;
  endfunction

  // latency in cycles from the entry cycle of a beat
  localparam int CD_FRAME_LAT = 1;
  localparam int CD_FFT_LAT = cd_fft_latency();
  localparam int CD_COEF_LAT = 3;
  localparam int CD_OUT_LAT = 1;
  localparam int CD_LAT = CD_FRAME_LAT + 2 * CD_FFT_LAT + CD_COEF_LAT + CD_OUT_LAT;

  // the coefficient select reads the bank CD_HOLD cycles after entry
  localparam int CD_HOLD = CD_FRAME_LAT + CD_FFT_LAT;

endpackage
