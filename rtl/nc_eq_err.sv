module nc_eq_err
  import nc_eq_pkg::*;
(
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_valid,
    input  logic                                   i_bank,
    input  logic     [   EQ_LANES-1:0][ SYM_W-1:0] i_x_sym_i,
    input  logic     [   EQ_LANES-1:0][ SYM_W-1:0] i_x_sym_q,
    input  logic     [   EQ_LANES-1:0][ SYM_W-1:0] i_y_sym_i,
    input  logic     [   EQ_LANES-1:0][ SYM_W-1:0] i_y_sym_q,
    input  eq_bank_t [            1:0]             i_banks,
    input  logic     [    EQ_POLS-1:0]             i_freq_wr,
    input  logic     [     FREQ_W-1:0]             i_freq_wr_data,
    input  logic                                   i_epm_clear,
    output logic     [    EQ_POLS-1:0][FREQ_W-1:0] o_freq,
    output logic     [    EQ_POLS-1:0][ EPM_W-1:0] o_epm,
    output logic                                   o_valid,
    output logic                                   o_bank,
    output logic     [ADAPT_LANES-1:0][ ERR_W-1:0] o_err_x_i,
    output logic     [ADAPT_LANES-1:0][ ERR_W-1:0] o_err_x_q,
    output logic     [ADAPT_LANES-1:0][ ERR_W-1:0] o_err_y_i,
    output logic     [ADAPT_LANES-1:0][ ERR_W-1:0] o_err_y_q
);

  // stages in cycles after the filter output
  localparam int DD_STAGE = EQ_LAT_SEARCH;
  localparam int DIFF_STAGE = DD_STAGE - 1;
  localparam int RING_STAGE = DIFF_STAGE - 1;
  localparam int POW_STAGE = RING_STAGE - 1;
  localparam int DELAY_STAGE = POW_STAGE - 1;
  localparam int RAW_STAGE = DD_STAGE + 1;
  localparam int ROUND_STAGE = RAW_STAGE + 1;
  localparam int SHIFT_STAGE = ROUND_STAGE + 1;
  localparam int OUT_STAGE = SHIFT_STAGE + 1;
  localparam int LANE_POW_STAGE = OUT_STAGE + 1;
  localparam int POW_HALF_STAGE = LANE_POW_STAGE + 1;
  localparam int EPM_STAGE = POW_HALF_STAGE + 1;

  // the read data are registered once before the power stage reads them
  localparam int DELAY_DEPTH = 32;
  localparam int DELAY_ADDR_W = $clog2(DELAY_DEPTH);
  localparam int DELAY_LAG = DELAY_STAGE - 2;
  localparam int DELAY_WIDTH = 2 * EQ_POLS * ADAPT_LANES * SYM_W;

  localparam int THRESHOLDS = NUM_RINGS - 1;
  localparam int SQ_GRID_W = 2 * GRID_W;
  localparam int RADIUS_DIFF_W = RING_SCALE_W + 1;
  localparam int RAW_W = RADIUS_DIFF_W + SYM_W;
  localparam int ROUND_W = RAW_W + 1;
  localparam int SPLIT_W = ROUND_W / 2;
  localparam int UPPER_W = ROUND_W - SPLIT_W;
  localparam int PART_W = (RADIUS_DIFF_W + 2) / 3;
  localparam int PART_HIGH_W = RADIUS_DIFF_W - 2 * PART_W;
  localparam int PROD_PART_W = SYM_W + PART_W + 1;
  localparam int PROD_HIGH_W = SYM_W + PART_HIGH_W;
  localparam int DD_RAW_W = DD_W + 2;
  localparam int LANE_POW_W = 2 * ERR_W;
  localparam int POW_SUM_W = LANE_POW_W + $clog2(ADAPT_LANES);
  localparam int POW_HALF_W = POW_SUM_W - 1;
  localparam int HALF_LANES = ADAPT_LANES / 2;
  localparam int ADAPT_SHIFT = $clog2(ADAPT_LANES);
  localparam int EPM_STEP_W = EPM_W + 1;
  localparam int EPM_SHIFT = 8;

  localparam logic signed [ERR_W-1:0] ERR_MAX = {1'b0, {(ERR_W - 1) {1'b1}}};
  localparam logic signed [ERR_W-1:0] ERR_MIN = {1'b1, {(ERR_W - 1) {1'b0}}};

  typedef logic [EQ_POLS-1:0][ADAPT_LANES-1:0][SYM_W-1:0] adapt_t;
  typedef logic [RING_SCALE_W-1:0] scale_t;

  if (OUT_STAGE != EQ_LAT_ERR) begin : g_check_latency
    $error("nc_eq_err: pipeline depth does not match EQ_LAT_ERR");
  end

  if (DELAY_LAG >= DELAY_DEPTH || DELAY_LAG < 1) begin : g_check_delay
    $error("nc_eq_err: delay line depth does not cover the search latency");
  end

  if ((1 << ADAPT_SHIFT) != ADAPT_LANES) begin : g_check_adapt
    $error("nc_eq_err: ADAPT_LANES must be a power of two");
  end

  // squared ring radius and midpoint of a format, in units of G^2
  function automatic logic [RING_Q_W-1:0] ring_mid(eq_format_e fmt, int ring);
    logic [RING_Q_W:0] pair;
    pair = (RING_Q_W + 1)'(ring_q(fmt, ring)) + (RING_Q_W + 1)'(ring_q(fmt, ring + 1));
    return RING_Q_W'(pair >> 1);
  endfunction

  logic                                                    valid_r         [          1:EPM_STAGE];
  logic                                                    bank_r          [          1:EPM_STAGE];

  // symbols of both polarizations
  logic        [     EQ_POLS-1:0][EQ_LANES-1:0][SYM_W-1:0] sym_i;
  logic        [     EQ_POLS-1:0][EQ_LANES-1:0][SYM_W-1:0] sym_q;
  adapt_t                                                  adapt_i;
  adapt_t                                                  adapt_q;

  // delay line
  logic        [DELAY_ADDR_W-1:0]                          delay_ptr_r;
  logic        [DELAY_ADDR_W-1:0]                          delay_wr_addr_r;
  logic        [DELAY_ADDR_W-1:0]                          delay_rd_addr;
  logic        [ DELAY_WIDTH-1:0]                          delay_rd_data;
  adapt_t                                                  delay_i;
  adapt_t                                                  delay_q;
  adapt_t                                                  y_i_r           [ DELAY_STAGE:DD_STAGE];
  adapt_t                                                  y_q_r           [ DELAY_STAGE:DD_STAGE];

  // per-beat ring tables
  logic        [      GRID_W-1:0]                          grid_r;
  eq_format_e                                              threshold_fmt_r;
  logic        [   SQ_GRID_W-1:0]                          grid_sq_r       [DELAY_STAGE:POW_STAGE];
  scale_t                                                  threshold_r     [           THRESHOLDS];
  scale_t                                                  radius_r        [            NUM_RINGS];

  // error and rounding by stage
  eq_format_e                                              radius_fmt_r;
  logic        [        R2_W-1:0]                          radius_sq_r;
  eq_mode_e                                                ring_mode_r;
  eq_mode_e                                                raw_mode_r;
  eq_mode_e                                                round_mode_r;
  logic        [     SHIFT_W-1:0]                          errsh_cma_r;
  logic        [     SHIFT_W-1:0]                          errsh_rde_r;
  logic        [     SHIFT_W-1:0]                          errsh_dd_r;
  logic        [     SHIFT_W-1:0]                          round_shift;
  logic signed [     ROUND_W-1:0]                          round_half;
  logic signed [     ROUND_W-1:0]                          round_half_r    [                    2];
  logic        [     SHIFT_W-1:0]                          round_shift_r   [                    2];
  logic        [     SHIFT_W-1:0]                          shift_r;
  logic        [     SPLIT_W-1:0]                          half_low;
  logic        [     UPPER_W-1:0]                          half_high;
  logic        [     EQ_POLS-1:0]                          dd_valid;
  logic        [     EQ_POLS-1:0]                          dd_bank;

  // error power monitor
  logic        [       EPM_W-1:0]                          epm_r           [              EQ_POLS];

  assign sym_i[0] = i_x_sym_i;
  assign sym_q[0] = i_x_sym_q;
  assign sym_i[1] = i_y_sym_i;
  assign sym_q[1] = i_y_sym_q;

  for (genvar pol = 0; pol < EQ_POLS; pol++) begin : g_adapt
    assign adapt_i[pol] = sym_i[pol][ADAPT_LAST:ADAPT_FIRST];
    assign adapt_q[pol] = sym_q[pol][ADAPT_LAST:ADAPT_FIRST];
  end

  // Adaptation lanes wait for the carrier search in the delay line. Its
  // macros are addressed from a registered copy of the pointer, so that the
  // pointer's own increment does not wait for the wires to every macro. The
  // copy leaves reset one word behind the pointer, and the read address stays
  // a fixed distance from the write address in every cycle, also before the
  // first reset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delay_ptr_r <= '0;
      delay_wr_addr_r <= '1;
    end else begin
      delay_ptr_r <= delay_ptr_r + 1'b1;
      delay_wr_addr_r <= delay_ptr_r;
    end
  end

  assign delay_rd_addr = delay_wr_addr_r - DELAY_ADDR_W'(DELAY_LAG);

  // The line is idle in reset, where its address register is not yet known.
  nc_ram_1r1w #(
      .WIDTH(DELAY_WIDTH),
      .DEPTH(DELAY_DEPTH)
  ) u_delay (
      .i_clk    (i_clk),
      .i_wr_en  (i_rst_n),
      .i_wr_addr(delay_wr_addr_r),
      .i_wr_data({adapt_i, adapt_q}),
      .i_rd_en  (i_rst_n),
      .i_rd_addr(delay_rd_addr),
      .o_rd_data(delay_rd_data)
  );

  assign {delay_i, delay_q} = delay_rd_data;

  always_ff @(posedge i_clk) begin
    y_i_r[DELAY_STAGE] <= delay_i;
    y_q_r[DELAY_STAGE] <= delay_q;
    for (int stage = DELAY_STAGE + 1; stage <= DD_STAGE; stage++) begin
      y_i_r[stage] <= y_i_r[stage-1];
      y_q_r[stage] <= y_q_r[stage-1];
    end
  end

  // Bank fields are registered before any logic reads them, because the bank
  // inputs carry the border's hold delay. The grid step is therefore taken a
  // stage ahead of its square, and the ring thresholds and radii follow.
  always_ff @(posedge i_clk) begin
    grid_r <= i_banks[bank_r[DELAY_STAGE-2]].grid;
    threshold_fmt_r <= i_banks[bank_r[DELAY_STAGE-1]].fmt;
    grid_sq_r[DELAY_STAGE] <= SQ_GRID_W'(grid_r * grid_r);
    for (int stage = DELAY_STAGE + 1; stage <= POW_STAGE; stage++) begin
      grid_sq_r[stage] <= grid_sq_r[stage-1];
    end
  end

  for (genvar ring = 0; ring < THRESHOLDS; ring++) begin : g_threshold
    always_ff @(posedge i_clk) begin
      if (ring < ring_count(threshold_fmt_r) - 1) begin
        threshold_r[ring] <=
            RING_SCALE_W'(ring_mid(threshold_fmt_r, ring) * grid_sq_r[DELAY_STAGE]);
      end else begin
        threshold_r[ring] <= '1;
      end
    end
  end

  for (genvar ring = 0; ring < NUM_RINGS; ring++) begin : g_radius
    always_ff @(posedge i_clk) begin
      radius_r[ring] <= RING_SCALE_W'(ring_q(radius_fmt_r, ring) * grid_sq_r[POW_STAGE]);
    end
  end

  // mode and error shifts, two cycles ahead of the rounding
  always_ff @(posedge i_clk) begin
    round_mode_r <= i_banks[bank_r[DD_STAGE-2]].mode;
    errsh_cma_r  <= i_banks[bank_r[DD_STAGE-2]].errsh_cma;
    errsh_rde_r  <= i_banks[bank_r[DD_STAGE-2]].errsh_rde;
    errsh_dd_r   <= i_banks[bank_r[DD_STAGE-2]].errsh_dd;
  end

  always_comb begin
    case (round_mode_r)
      MODE_CMA: round_shift = errsh_cma_r;
      MODE_RDE: round_shift = errsh_rde_r;
      default:  round_shift = errsh_dd_r;
    endcase
    round_half = (round_shift == '0) ? '0 : ROUND_W'(1) <<< (round_shift - 1'b1);
  end

  // other bank fields and the rounding by stage
  always_ff @(posedge i_clk) begin
    radius_fmt_r <= i_banks[bank_r[POW_STAGE-1]].fmt;
    radius_sq_r <= i_banks[bank_r[POW_STAGE-1]].r2;
    ring_mode_r <= i_banks[bank_r[RING_STAGE-1]].mode;
    raw_mode_r <= i_banks[bank_r[DD_STAGE-1]].mode;
    round_half_r[0] <= round_half;
    round_half_r[1] <= round_half_r[0];
    round_shift_r[0] <= round_shift;
    round_shift_r[1] <= round_shift_r[0];
    shift_r <= round_shift_r[1];
  end

  assign half_low  = round_half_r[0][SPLIT_W-1:0];
  assign half_high = round_half_r[1][ROUND_W-1:SPLIT_W];

  for (genvar pol = 0; pol < EQ_POLS; pol++) begin : g_pol
    logic        [SEARCH_LANES-1:0][SYM_W-1:0] search_i;
    logic        [SEARCH_LANES-1:0][SYM_W-1:0] search_q;
    logic        [ ADAPT_LANES-1:0][ DD_W-1:0] dd_i;
    logic        [ ADAPT_LANES-1:0][ DD_W-1:0] dd_q;
    logic        [ ADAPT_LANES-1:0][ERR_W-1:0] err_i_r;
    logic        [ ADAPT_LANES-1:0][ERR_W-1:0] err_q_r;
    logic        [  LANE_POW_W-1:0]            lane_pow_r[ADAPT_LANES];
    logic        [  POW_HALF_W-1:0]            pow_half  [          2];
    logic        [  POW_HALF_W-1:0]            pow_half_r[          2];
    logic        [   POW_SUM_W-1:0]            epm_pow_r;
    logic signed [  EPM_STEP_W-1:0]            epm_diff;
    logic signed [  EPM_STEP_W-1:0]            epm_step;
    logic        [  EPM_STEP_W-1:0]            epm_sum;
    logic        [       EPM_W-1:0]            epm_nxt;

    assign search_i = sym_i[pol][SEARCH_LAST:SEARCH_FIRST];
    assign search_q = sym_q[pol][SEARCH_LAST:SEARCH_FIRST];

    // frequency estimate and carrier search
    nc_eq_freq u_freq (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_valid  (i_valid),
        .i_bank   (i_bank),
        .i_sym_i  (search_i),
        .i_sym_q  (search_q),
        .i_banks  (i_banks),
        .i_wr     (i_freq_wr[pol]),
        .i_wr_data(i_freq_wr_data),
        .o_freq   (o_freq[pol])
    );

    nc_eq_search u_search (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_valid),
        .i_bank (i_bank),
        .i_sym_i(search_i),
        .i_sym_q(search_q),
        .i_freq (o_freq[pol]),
        .i_banks(i_banks),
        .o_valid(dd_valid[pol]),
        .o_bank (dd_bank[pol]),
        .o_dd_i (dd_i),
        .o_dd_q (dd_q)
    );

    for (genvar lane = 0; lane < ADAPT_LANES; lane++) begin : g_lane
      logic signed [        SYM_W-1:0] pow_y_i;
      logic signed [        SYM_W-1:0] pow_y_q;
      logic        [       POW2_W-1:0] pow_r;
      logic        [   THRESHOLDS-1:0] above;
      logic        [    NUM_RINGS-1:0] ring_hot;
      logic        [    NUM_RINGS-1:0] ring_hot_r;
      logic        [       POW2_W-1:0] ring_pow_r;
      logic signed [RADIUS_DIFF_W-1:0] cma_diff_r;
      scale_t                          radius;
      logic signed [RADIUS_DIFF_W-1:0] diff_r;
      logic signed [        SYM_W-1:0] diff_y_i;
      logic signed [        SYM_W-1:0] diff_y_q;
      logic signed [         PART_W:0] diff_low;
      logic signed [         PART_W:0] diff_mid;
      logic signed [  PART_HIGH_W-1:0] diff_high;
      logic signed [  PROD_PART_W-1:0] prod_low_i_r;
      logic signed [  PROD_PART_W-1:0] prod_low_q_r;
      logic signed [  PROD_PART_W-1:0] prod_mid_i_r;
      logic signed [  PROD_PART_W-1:0] prod_mid_q_r;
      logic signed [  PROD_HIGH_W-1:0] prod_high_i_r;
      logic signed [  PROD_HIGH_W-1:0] prod_high_q_r;
      logic signed [        SYM_W-1:0] dd_y_i;
      logic signed [        SYM_W-1:0] dd_y_q;
      logic signed [         DD_W-1:0] dd_lane_i;
      logic signed [         DD_W-1:0] dd_lane_q;
      logic signed [     DD_RAW_W-1:0] dd_raw_i;
      logic signed [     DD_RAW_W-1:0] dd_raw_q;
      logic signed [      ROUND_W-1:0] term_i        [3];
      logic signed [      ROUND_W-1:0] term_q        [3];
      logic        [      SPLIT_W+1:0] low_i;
      logic        [      SPLIT_W+1:0] low_q;
      logic        [      SPLIT_W+1:0] low_i_r;
      logic        [      SPLIT_W+1:0] low_q_r;
      logic        [      UPPER_W-1:0] upper_i_r     [3];
      logic        [      UPPER_W-1:0] upper_q_r     [3];
      logic signed [      ROUND_W-1:0] round_i_r;
      logic signed [      ROUND_W-1:0] round_q_r;
      logic signed [      ROUND_W-1:0] scaled_i_r;
      logic signed [      ROUND_W-1:0] scaled_q_r;
      logic signed [        ERR_W-1:0] err_i;
      logic signed [        ERR_W-1:0] err_q;
      logic signed [        ERR_W-1:0] err_out_i;
      logic signed [        ERR_W-1:0] err_out_q;

      // power of the symbol
      assign pow_y_i = y_i_r[DELAY_STAGE][pol][lane];
      assign pow_y_q = y_q_r[DELAY_STAGE][pol][lane];

      always_ff @(posedge i_clk) begin
        pow_r <= POW2_W'(pow_y_i * pow_y_i) + POW2_W'(pow_y_q * pow_y_q);
      end

      // ring of the power, one-hot
      always_comb begin
        for (int ring = 0; ring < THRESHOLDS; ring++) begin
          above[ring] = scale_t'(pow_r) >= threshold_r[ring];
        end
        ring_hot[0] = !above[0];
        for (int ring = 1; ring < THRESHOLDS; ring++) begin
          ring_hot[ring] = above[ring-1] && !above[ring];
        end
        ring_hot[NUM_RINGS-1] = above[THRESHOLDS-1];
      end

      always_ff @(posedge i_clk) begin
        ring_hot_r <= ring_hot;
        ring_pow_r <= pow_r;
        cma_diff_r <= RADIUS_DIFF_W'(pow_r) - RADIUS_DIFF_W'(radius_sq_r);
      end

      // distance to the radius of the mode
      always_comb begin
        radius = '0;
        for (int ring = 0; ring < NUM_RINGS; ring++) begin
          radius |= ring_hot_r[ring] ? radius_r[ring] : '0;
        end
      end

      always_ff @(posedge i_clk) begin
        if (ring_mode_r == MODE_RDE) begin
          diff_r <= RADIUS_DIFF_W'(ring_pow_r) - RADIUS_DIFF_W'(radius);
        end else begin
          diff_r <= cma_diff_r;
        end
      end

      // constant-modulus and radius-directed product, in three parts of the
      // distance to meet the clock
      assign diff_y_i  = y_i_r[DIFF_STAGE][pol][lane];
      assign diff_y_q  = y_q_r[DIFF_STAGE][pol][lane];
      assign diff_low  = {1'b0, diff_r[PART_W-1:0]};
      assign diff_mid  = {1'b0, diff_r[2*PART_W-1:PART_W]};
      assign diff_high = diff_r[RADIUS_DIFF_W-1:2*PART_W];

      always_ff @(posedge i_clk) begin
        prod_low_i_r  <= PROD_PART_W'(diff_y_i * diff_low);
        prod_low_q_r  <= PROD_PART_W'(diff_y_q * diff_low);
        prod_mid_i_r  <= PROD_PART_W'(diff_y_i * diff_mid);
        prod_mid_q_r  <= PROD_PART_W'(diff_y_q * diff_mid);
        prod_high_i_r <= PROD_HIGH_W'(diff_y_i * diff_high);
        prod_high_q_r <= PROD_HIGH_W'(diff_y_q * diff_high);
      end

      // decision-directed term and the error of the mode
      assign dd_y_i    = y_i_r[DD_STAGE][pol][lane];
      assign dd_y_q    = y_q_r[DD_STAGE][pol][lane];
      assign dd_lane_i = dd_i[lane];
      assign dd_lane_q = dd_q[lane];

      // The error of the mode and its rounding constant are added in two
      // cycles, the low half of every term first, because one carry chain over
      // the whole width does not meet the clock at full size.
      always_comb begin
        dd_raw_i = (DD_RAW_W'(dd_y_i) <<< DD_FRAC) - DD_RAW_W'(dd_lane_i);
        dd_raw_q = (DD_RAW_W'(dd_y_q) <<< DD_FRAC) - DD_RAW_W'(dd_lane_q);
        if (raw_mode_r == MODE_DD) begin
          term_i = '{ROUND_W'(dd_raw_i), '0, '0};
          term_q = '{ROUND_W'(dd_raw_q), '0, '0};
        end else begin
          term_i = '{
              ROUND_W'(prod_high_i_r) <<< (2 * PART_W),
              ROUND_W'(prod_mid_i_r) <<< PART_W,
              ROUND_W'(prod_low_i_r)
          };
          term_q = '{
              ROUND_W'(prod_high_q_r) <<< (2 * PART_W),
              ROUND_W'(prod_mid_q_r) <<< PART_W,
              ROUND_W'(prod_low_q_r)
          };
        end
        low_i = (SPLIT_W + 2)'(term_i[0][SPLIT_W-1:0]) + (SPLIT_W + 2)'(term_i[1][SPLIT_W-1:0])
            + (SPLIT_W + 2)'(term_i[2][SPLIT_W-1:0]) + (SPLIT_W + 2)'(half_low);
        low_q = (SPLIT_W + 2)'(term_q[0][SPLIT_W-1:0]) + (SPLIT_W + 2)'(term_q[1][SPLIT_W-1:0])
            + (SPLIT_W + 2)'(term_q[2][SPLIT_W-1:0]) + (SPLIT_W + 2)'(half_low);
      end

      always_ff @(posedge i_clk) begin
        low_i_r <= low_i;
        low_q_r <= low_q;
        for (int term = 0; term < 3; term++) begin
          upper_i_r[term] <= term_i[term][ROUND_W-1:SPLIT_W];
          upper_q_r[term] <= term_q[term][ROUND_W-1:SPLIT_W];
        end
      end

      // rounding by the error shift, then saturation
      always_ff @(posedge i_clk) begin
        round_i_r <= {
          upper_i_r[0] + upper_i_r[1] + upper_i_r[2] + half_high + UPPER_W'(low_i_r[SPLIT_W+:2]),
          low_i_r[SPLIT_W-1:0]
        };
        round_q_r <= {
          upper_q_r[0] + upper_q_r[1] + upper_q_r[2] + half_high + UPPER_W'(low_q_r[SPLIT_W+:2]),
          low_q_r[SPLIT_W-1:0]
        };
      end

      always_ff @(posedge i_clk) begin
        scaled_i_r <= round_i_r >>> shift_r;
        scaled_q_r <= round_q_r >>> shift_r;
      end

      always_comb begin
        if (scaled_i_r > ROUND_W'(ERR_MAX)) begin
          err_i = ERR_MAX;
        end else if (scaled_i_r < ROUND_W'(ERR_MIN)) begin
          err_i = ERR_MIN;
        end else begin
          err_i = ERR_W'(scaled_i_r);
        end

        if (scaled_q_r > ROUND_W'(ERR_MAX)) begin
          err_q = ERR_MAX;
        end else if (scaled_q_r < ROUND_W'(ERR_MIN)) begin
          err_q = ERR_MIN;
        end else begin
          err_q = ERR_W'(scaled_q_r);
        end
      end

      always_ff @(posedge i_clk) begin
        err_i_r[lane] <= err_i;
        err_q_r[lane] <= err_q;
      end

      // error power of the lane
      assign err_out_i = err_i_r[lane];
      assign err_out_q = err_q_r[lane];

      always_ff @(posedge i_clk) begin
        lane_pow_r[lane] <= LANE_POW_W'(err_out_i * err_out_i) + LANE_POW_W'(err_out_q * err_out_q);
      end

      a_ring_one_hot :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[RING_STAGE] |-> $onehot(
          ring_hot_r
      ))
      else $error("ring selection not one-hot");
    end

    // error power monitor, the lane powers summed in two halves first
    always_comb begin
      for (int half = 0; half < 2; half++) begin
        pow_half[half] = '0;
        for (int lane = 0; lane < HALF_LANES; lane++) begin
          pow_half[half] += POW_HALF_W'(lane_pow_r[half*HALF_LANES+lane]);
        end
      end
    end

    always_ff @(posedge i_clk) begin
      pow_half_r <= pow_half;
      epm_pow_r  <= (POW_SUM_W'(pow_half_r[0]) + POW_SUM_W'(pow_half_r[1])) >> ADAPT_SHIFT;
    end

    always_comb begin
      epm_diff = EPM_STEP_W'(epm_pow_r) - EPM_STEP_W'(epm_r[pol]);
      epm_step = epm_diff >>> EPM_SHIFT;
      epm_sum  = EPM_STEP_W'(epm_r[pol]) + epm_step;
      epm_nxt  = EPM_W'(epm_sum);
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_epm_clear) begin
        epm_r[pol] <= '0;
      end else if (valid_r[EPM_STAGE]) begin
        epm_r[pol] <= epm_nxt;
      end
    end

    assign o_epm[pol] = epm_r[pol];

    // the monitor moves towards the beat's power and never wraps
    a_epm_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[EPM_STAGE] |-> !epm_sum[EPM_STEP_W-1])
    else $error("error power monitor out of range");

    if (pol == 0) begin : g_out_x
      assign o_err_x_i = err_i_r;
      assign o_err_x_q = err_q_r;
    end else begin : g_out_y
      assign o_err_y_i = err_i_r;
      assign o_err_y_q = err_q_r;
    end
  end

  assign o_valid = valid_r[OUT_STAGE];
  assign o_bank  = bank_r[OUT_STAGE];

  // beat tags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 1; stage <= EPM_STAGE; stage++) begin
        valid_r[stage] <= 1'b0;
      end
    end else begin
      valid_r[1] <= i_valid;
      for (int stage = 2; stage <= EPM_STAGE; stage++) begin
        valid_r[stage] <= valid_r[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    bank_r[1] <= i_bank;
    for (int stage = 2; stage <= EPM_STAGE; stage++) begin
      bank_r[stage] <= bank_r[stage-1];
    end
  end

  // the search returns each beat in step with the error pipeline
  for (genvar pol = 0; pol < EQ_POLS; pol++) begin : g_check_search
    a_search_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) dd_valid[pol] == valid_r[DD_STAGE])
    else $error("carrier search out of step");
    a_search_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[DD_STAGE] |-> dd_bank[pol] == bank_r[DD_STAGE])
    else $error("carrier search bank tag differs");
  end

endmodule
