module nc_eq_freq
  import nc_eq_pkg::*;
(
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_valid,
    input  logic                                   i_bank,
    input  logic     [SEARCH_LANES-1:0][SYM_W-1:0] i_sym_i,
    input  logic     [SEARCH_LANES-1:0][SYM_W-1:0] i_sym_q,
    input  eq_bank_t [             1:0]            i_banks,
    input  logic                                   i_wr,
    input  logic     [      FREQ_W-1:0]            i_wr_data,
    output logic     [      FREQ_W-1:0]            o_freq
);

  localparam int DIFFS = SEARCH_LANES - 1;
  localparam int Z4_LOW_W = Z4_W / 2;
  localparam int Z4_HIGH_W = Z4_W - Z4_LOW_W;
  localparam int SUM_LOW_W = Z4_LOW_W + $clog2(DIFFS);
  localparam int SUM_HIGH_W = Z4_HIGH_W + $clog2(DIFFS);

  localparam int Z_W = DIFF_W;
  localparam int Z_ROUND_W = Z_W + 1;

  localparam int SQ1_W = 2 * Z1_W + 1;
  localparam int SQ2_W = 2 * Z2_W + 1;
  localparam int LOOP_W = FACC_W + 1;
  localparam int SPREAD_W = FACC_W - FMEAN_W;
  localparam int SHIFTS = SPREAD_W + 1;

  localparam int CORDIC_W = FMEAN_W + 2;
  localparam int LOW_W = CORDIC_W / 2;
  localparam int HIGH_W = CORDIC_W - LOW_W;
  localparam int SQ2_LOW_W = (Z2_W + 1) / 2;
  localparam int SQ2_PART_W = SQ2_W - SQ2_LOW_W + 2;
  localparam int FRONT_STAGES = 8;
  localparam int ACC_STAGE = FRONT_STAGES;
  localparam int FOLD_STAGE = ACC_STAGE + 2;
  localparam int LAST_ITER = FCORDIC_ITER - 3;
  localparam int LAST_STAGE = FOLD_STAGE + 2 * LAST_ITER + 2;
  localparam logic [FREQ_W-1:0] HALF_TURN = FREQ_W'(1 << (FREQ_W - 1));
  localparam logic signed [Z1_W-1:0] Z1_MAX = {1'b0, {(Z1_W - 1) {1'b1}}};
  localparam logic signed [Z1_W-1:0] Z1_MIN = {1'b1, {(Z1_W - 1) {1'b0}}};

  // atan(2^-i) in 65536 counts per turn
  localparam int ATAN[FCORDIC_ITER] = '{
      8192,
      4836,
      2555,
      1297,
      651,
      326,
      163,
      81,
      41,
      20,
      10,
      5,
      3,
      1,
      1,
      0
  };

  typedef logic signed [CORDIC_W-1:0] coord_t;
  typedef logic signed [FACC_W-1:0] facc_t;
  typedef logic [SUM_LOW_W-1:0] sum_low_t;
  typedef logic signed [SUM_HIGH_W-1:0] sum_high_t;
  typedef logic signed [SQ2_PART_W-1:0] sq2_part_t;

  // one half of a two-cycle add or subtract
  typedef struct packed {
    logic [LOW_W-1:0]  low;
    logic              carry;
    logic [HIGH_W-1:0] high_a;
    logic [HIGH_W-1:0] high_b;
  } split_t;

  if (LAST_STAGE != EQ_FREQ_WRITE - EQ_LAT_FIR) begin : g_check_latency
    $error("nc_eq_freq: pipeline depth does not match EQ_FREQ_WRITE");
  end

  if (ATAN[FCORDIC_ITER-1] != 0) begin : g_check_iterations
    $error("nc_eq_freq: the last CORDIC iteration is dropped, so its atan must be zero");
  end

  // low half of a + b or a - b, with the high operands kept for the next cycle
  function automatic split_t split_low(coord_t a, coord_t b, logic subtract);
    logic [CORDIC_W-1:0] b_in;
    logic [LOW_W:0] low_sum;

    b_in = subtract ? ~b : b;
    low_sum = (LOW_W + 1)'(a[LOW_W-1:0]) + (LOW_W + 1)'(b_in[LOW_W-1:0]) + (LOW_W + 1)'(subtract);
    split_low.low = low_sum[LOW_W-1:0];
    split_low.carry = low_sum[LOW_W];
    split_low.high_a = a[CORDIC_W-1:LOW_W];
    split_low.high_b = b_in[CORDIC_W-1:LOW_W];
  endfunction

  function automatic coord_t split_high(split_t part);
    logic [HIGH_W-1:0] high;

    high = part.high_a + part.high_b + HIGH_W'(part.carry);
    return {high, part.low};
  endfunction

  // whether the mean is acc >> t by the rule, for the assertion
  function automatic logic follows_rule(facc_t re, facc_t im, logic signed [FMEAN_W-1:0] mean_re,
                                        logic signed [FMEAN_W-1:0] mean_im);
    int needed;

    needed = SPREAD_W;
    for (int trial = SPREAD_W - 1; trial >= 0; trial--) begin
      if ((re >>> trial) == FACC_W'(FMEAN_W'(re >>> trial))
          && (im >>> trial) == FACC_W'(FMEAN_W'(im >>> trial))) begin
        needed = trial;
      end
    end
    return FACC_W'(mean_re) == (re >>> needed) && FACC_W'(mean_im) == (im >>> needed);
  endfunction

  logic                        valid_r      [           1:ACC_STAGE];
  logic                        bank_r       [           1:ACC_STAGE];
  logic                        update_r     [ACC_STAGE+1:LAST_STAGE];

  // fourth power by lane
  logic signed [    SYM_W-1:0] sym_i_r      [          SEARCH_LANES];
  logic signed [    SYM_W-1:0] sym_q_r      [          SEARCH_LANES];
  logic signed [Z_ROUND_W-1:0] z_half;
  logic        [    ZSH_W-1:0] zsh_r        [                     2];
  logic signed [Z_ROUND_W-1:0] z_round_i_r  [                 DIFFS];
  logic signed [Z_ROUND_W-1:0] z_round_q_r  [                 DIFFS];
  logic signed [     Z1_W-1:0] z1_i_r       [                 DIFFS];
  logic signed [     Z1_W-1:0] z1_q_r       [                 DIFFS];
  logic signed [       Z1_W:0] z1_sum_r     [                 DIFFS];
  logic signed [       Z1_W:0] z1_diff_r    [                 DIFFS];
  logic signed [    SQ1_W-1:0] sq1_re_r     [                 DIFFS];
  logic signed [    SQ1_W-1:0] sq1_im_r     [                 DIFFS];
  logic signed [     Z2_W-1:0] z2_i_r       [                 DIFFS];
  logic signed [     Z2_W-1:0] z2_q_r       [                 DIFFS];
  logic signed [       Z2_W:0] z2_sum_r     [                 DIFFS];
  logic signed [       Z2_W:0] z2_diff_r    [                 DIFFS];
  sq2_part_t                   sq2_re_high_r[                 DIFFS];
  sq2_part_t                   sq2_re_low_r [                 DIFFS];
  sq2_part_t                   sq2_im_high_r[                 DIFFS];
  sq2_part_t                   sq2_im_low_r [                 DIFFS];
  logic signed [     Z4_W-1:0] z4_i_r       [                 DIFFS];
  logic signed [     Z4_W-1:0] z4_q_r       [                 DIFFS];
  logic signed [    SQ2_W-1:0] z4_i_wide    [                 DIFFS];
  logic signed [    SQ2_W-1:0] z4_q_wide    [                 DIFFS];
  sum_low_t                    sum_low_i;
  sum_low_t                    sum_low_q;
  sum_high_t                   sum_high_i;
  sum_high_t                   sum_high_q;
  sum_low_t                    sum_low_i_r;
  sum_low_t                    sum_low_q_r;
  sum_high_t                   sum_high_i_r;
  sum_high_t                   sum_high_q_r;

  // averaging register
  logic        [   FAVG_W-1:0] acc_favg_r;
  logic                        acc_hold_r;
  logic                        acc_update;
  logic signed [   LOOP_W-1:0] acc_i_nxt;
  logic signed [   LOOP_W-1:0] acc_q_nxt;
  facc_t                       acc_i_r;
  facc_t                       acc_q_r;

  // mean
  logic        [ SPREAD_W-1:0] mean_spread;
  logic        [   SHIFTS-1:0] mean_fits;
  logic        [   SHIFTS-1:0] mean_take;
  logic signed [  FMEAN_W-1:0] mean_i;
  logic signed [  FMEAN_W-1:0] mean_q;
  logic signed [  FMEAN_W-1:0] mean_i_r;
  logic signed [  FMEAN_W-1:0] mean_q_r;

  // cordic
  coord_t                      x_r          [           0:LAST_ITER];
  coord_t                      y_r          [           0:LAST_ITER];
  logic        [   FREQ_W-1:0] z_r          [           0:LAST_ITER];
  logic                        zero_r       [           0:LAST_ITER];
  split_t                      x_part_r     [         0:LAST_ITER-1];
  split_t                      y_part_r     [           0:LAST_ITER];
  logic        [   FREQ_W-1:0] z_part_r     [         0:LAST_ITER-1];
  logic                        zero_part_r  [           0:LAST_ITER];
  logic        [   FREQ_W-1:0] freq_up_r;
  logic        [   FREQ_W-1:0] freq_down_r;
  coord_t                      y_last;
  logic        [   FREQ_W-1:0] freq_nxt;
  logic        [   FREQ_W-1:0] freq_r;

  // input symbols and the scaling of the beat
  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < SEARCH_LANES; lane++) begin
      sym_i_r[lane] <= i_sym_i[lane];
      sym_q_r[lane] <= i_sym_q[lane];
    end
    zsh_r[0] <= i_banks[i_bank].zsh;
    zsh_r[1] <= zsh_r[0];
  end

  // The rounding constant is decoded from the registered shift beside the
  // products, to keep the bank input's hold delay out of the decode.
  assign z_half = (zsh_r[0] == '0) ? '0 : Z_ROUND_W'(1) <<< (zsh_r[0] - 1'b1);

  // differential fourth power per lane pair
  for (genvar lane = 0; lane < DIFFS; lane++) begin : g_lane
    logic signed [    SYM_W-1:0] cur_i;
    logic signed [    SYM_W-1:0] cur_q;
    logic signed [    SYM_W-1:0] prev_i;
    logic signed [    SYM_W-1:0] prev_q;
    logic signed [Z_ROUND_W-1:0] z_i_scaled;
    logic signed [Z_ROUND_W-1:0] z_q_scaled;
    logic signed [     Z1_W-1:0] z1_i;
    logic signed [     Z1_W-1:0] z1_q;
    logic signed [     Z2_W-1:0] z2_i;
    logic signed [     Z2_W-1:0] z2_q;
    logic signed [    SQ2_W-1:0] sq2_re;
    logic signed [    SQ2_W-1:0] sq2_im;

    assign cur_i  = sym_i_r[lane+1];
    assign cur_q  = sym_q_r[lane+1];
    assign prev_i = sym_i_r[lane];
    assign prev_q = sym_q_r[lane];

    // products and the rounding constant in one sum
    always_ff @(posedge i_clk) begin
      z_round_i_r[lane] <= Z_ROUND_W'(cur_i * prev_i) + Z_ROUND_W'(cur_q * prev_q) + z_half;
      z_round_q_r[lane] <= Z_ROUND_W'(cur_q * prev_i) - Z_ROUND_W'(cur_i * prev_q) + z_half;
    end

    // shift and saturation to z1
    always_comb begin
      z_i_scaled = z_round_i_r[lane] >>> zsh_r[1];
      z_q_scaled = z_round_q_r[lane] >>> zsh_r[1];
      if (z_i_scaled > Z_ROUND_W'(Z1_MAX)) begin
        z1_i = Z1_MAX;
      end else if (z_i_scaled < Z_ROUND_W'(Z1_MIN)) begin
        z1_i = Z1_MIN;
      end else begin
        z1_i = Z1_W'(z_i_scaled);
      end
      if (z_q_scaled > Z_ROUND_W'(Z1_MAX)) begin
        z1_q = Z1_MAX;
      end else if (z_q_scaled < Z_ROUND_W'(Z1_MIN)) begin
        z1_q = Z1_MIN;
      end else begin
        z1_q = Z1_W'(z_q_scaled);
      end
    end

    // square to z2, with the real part as (i + q) * (i - q)
    always_comb begin
      z2_i = Z2_W'((sq1_re_r[lane] + SQ1_W'(1 << (Z2_SHIFT - 1))) >>> Z2_SHIFT);
      z2_q = Z2_W'((sq1_im_r[lane] + SQ1_W'(1 << (Z2_SHIFT - 1))) >>> Z2_SHIFT);
    end

    // The square of z2 is registered as two partial products, split on the
    // second factor, and added with its rounding constant in the next stage.
    always_comb begin
      sq2_re = (SQ2_W'(sq2_re_high_r[lane]) <<< SQ2_LOW_W) + SQ2_W'(sq2_re_low_r[lane]);
      sq2_im = ((SQ2_W'(sq2_im_high_r[lane]) <<< SQ2_LOW_W) + SQ2_W'(sq2_im_low_r[lane])) <<< 1;
    end

    assign z4_i_wide[lane] = (sq2_re + SQ2_W'(1 << (Z4_SHIFT - 1))) >>> Z4_SHIFT;
    assign z4_q_wide[lane] = (sq2_im + SQ2_W'(1 << (Z4_SHIFT - 1))) >>> Z4_SHIFT;

    always_ff @(posedge i_clk) begin
      z1_i_r[lane] <= z1_i;
      z1_q_r[lane] <= z1_q;
      z1_sum_r[lane] <= (Z1_W + 1)'(z1_i) + (Z1_W + 1)'(z1_q);
      z1_diff_r[lane] <= (Z1_W + 1)'(z1_i) - (Z1_W + 1)'(z1_q);
      sq1_re_r[lane] <= SQ1_W'(z1_sum_r[lane] * z1_diff_r[lane]);
      sq1_im_r[lane] <= SQ1_W'(z1_i_r[lane] * z1_q_r[lane]) <<< 1;
      z2_i_r[lane] <= z2_i;
      z2_q_r[lane] <= z2_q;
      z2_sum_r[lane] <= (Z2_W + 1)'(z2_i) + (Z2_W + 1)'(z2_q);
      z2_diff_r[lane] <= (Z2_W + 1)'(z2_i) - (Z2_W + 1)'(z2_q);
      sq2_re_high_r[lane] <= SQ2_PART_W'(z2_sum_r[lane] * $signed(z2_diff_r[lane][Z2_W:SQ2_LOW_W]));
      sq2_re_low_r[lane] <= SQ2_PART_W'(z2_sum_r[lane] * $signed(
          {1'b0, z2_diff_r[lane][SQ2_LOW_W-1:0]}
      ));
      sq2_im_high_r[lane] <= SQ2_PART_W'(z2_i_r[lane] * $signed(z2_q_r[lane][Z2_W-1:SQ2_LOW_W]));
      sq2_im_low_r[lane] <= SQ2_PART_W'(z2_i_r[lane] * $signed(
          {1'b0, z2_q_r[lane][SQ2_LOW_W-1:0]}
      ));
      z4_i_r[lane] <= Z4_W'(z4_i_wide[lane]);
      z4_q_r[lane] <= Z4_W'(z4_q_wide[lane]);
    end
  end

  // The lanes are summed as the low and the high half of z4 apart, and the
  // averaging register joins the two sums, because one carry chain over the
  // whole sum does not meet the clock at full size.
  always_comb begin
    sum_low_i  = '0;
    sum_low_q  = '0;
    sum_high_i = '0;
    sum_high_q = '0;
    for (int lane = 0; lane < DIFFS; lane++) begin
      sum_low_i += SUM_LOW_W'(z4_i_r[lane][Z4_LOW_W-1:0]);
      sum_low_q += SUM_LOW_W'(z4_q_r[lane][Z4_LOW_W-1:0]);
      sum_high_i += SUM_HIGH_W'($signed(z4_i_r[lane][Z4_W-1:Z4_LOW_W]));
      sum_high_q += SUM_HIGH_W'($signed(z4_q_r[lane][Z4_W-1:Z4_LOW_W]));
    end
  end

  always_ff @(posedge i_clk) begin
    sum_low_i_r  <= sum_low_i;
    sum_low_q_r  <= sum_low_q;
    sum_high_i_r <= sum_high_i;
    sum_high_q_r <= sum_high_q;
  end

  // averaging register, holding 2^FAVG times the mean, with the settings of
  // the beat registered one cycle ahead
  always_ff @(posedge i_clk) begin
    acc_favg_r <= i_banks[bank_r[ACC_STAGE-1]].favg;
    acc_hold_r <= i_banks[bank_r[ACC_STAGE-1]].fhold;
  end

  assign acc_update = valid_r[ACC_STAGE] && !acc_hold_r;

  always_comb begin
    acc_i_nxt = LOOP_W'(acc_i_r) - LOOP_W'(acc_i_r >>> acc_favg_r)
        + (LOOP_W'(sum_high_i_r) <<< Z4_LOW_W) + LOOP_W'($signed({1'b0, sum_low_i_r}));
    acc_q_nxt = LOOP_W'(acc_q_r) - LOOP_W'(acc_q_r >>> acc_favg_r)
        + (LOOP_W'(sum_high_q_r) <<< Z4_LOW_W) + LOOP_W'($signed({1'b0, sum_low_q_r}));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_i_r <= '0;
      acc_q_r <= '0;
    end else if (acc_update) begin
      acc_i_r <= FACC_W'(acc_i_nxt);
      acc_q_r <= FACC_W'(acc_q_nxt);
    end
  end

  // The CORDIC takes acc >>> t, with t the least shift that brings both
  // components into FMEAN_W, because the register can hold the mean scaled by
  // any FAVG it was built under. The shift is picked one-hot from the sign
  // spread of the top bits, to keep a count encoder out of the path ahead of
  // the shifter.
  always_comb begin
    for (int bit_index = 0; bit_index < SPREAD_W; bit_index++) begin
      mean_spread[bit_index] =
          (acc_i_r[FMEAN_W+bit_index] != acc_i_r[FMEAN_W-1+bit_index])
          || (acc_q_r[FMEAN_W+bit_index] != acc_q_r[FMEAN_W-1+bit_index]);
    end
    for (int shift = 0; shift < SHIFTS; shift++) begin
      mean_fits[shift] = (mean_spread >> shift) == '0;
    end
    mean_take = mean_fits & ~{mean_fits[SHIFTS-2:0], 1'b0};

    mean_i = '0;
    mean_q = '0;
    for (int shift = 0; shift < SHIFTS; shift++) begin
      mean_i |= {FMEAN_W{mean_take[shift]}} & FMEAN_W'(acc_i_r >>> shift);
      mean_q |= {FMEAN_W{mean_take[shift]}} & FMEAN_W'(acc_q_r >>> shift);
    end
  end

  always_ff @(posedge i_clk) begin
    mean_i_r <= mean_i;
    mean_q_r <= mean_q;
  end

  // cordic fold to the right half-plane
  always_ff @(posedge i_clk) begin
    if (mean_i_r < 0) begin
      x_r[0] <= -CORDIC_W'(mean_i_r);
      y_r[0] <= -CORDIC_W'(mean_q_r);
      z_r[0] <= HALF_TURN;
    end else begin
      x_r[0] <= CORDIC_W'(mean_i_r);
      y_r[0] <= CORDIC_W'(mean_q_r);
      z_r[0] <= '0;
    end
    zero_r[0] <= (mean_i_r == '0) && (mean_q_r == '0);
  end

  // cordic iterations, each over two stages, the low halves first
  for (genvar iter = 0; iter < LAST_ITER; iter++) begin : g_cordic
    logic turn_down;

    assign turn_down = y_r[iter] < 0;

    always_ff @(posedge i_clk) begin
      x_part_r[iter] <= split_low(x_r[iter], y_r[iter] >>> iter, turn_down);
      y_part_r[iter] <= split_low(y_r[iter], x_r[iter] >>> iter, !turn_down);
      if (turn_down) begin
        z_part_r[iter] <= z_r[iter] - FREQ_W'(ATAN[iter]);
      end else begin
        z_part_r[iter] <= z_r[iter] + FREQ_W'(ATAN[iter]);
      end
      zero_part_r[iter] <= zero_r[iter];
    end

    always_ff @(posedge i_clk) begin
      x_r[iter+1] <= split_high(x_part_r[iter]);
      y_r[iter+1] <= split_high(y_part_r[iter]);
      z_r[iter+1] <= z_part_r[iter];
      zero_r[iter+1] <= zero_part_r[iter];
    end
  end

  // The last two stages take y and z of iteration 13 and z alone of
  // iteration 14. Iteration 15 is left out because its atan rounds to zero.
  always_ff @(posedge i_clk) begin
    y_part_r[LAST_ITER] <= split_low(
        y_r[LAST_ITER], x_r[LAST_ITER] >>> LAST_ITER, y_r[LAST_ITER] >= 0
    );
    zero_part_r[LAST_ITER] <= zero_r[LAST_ITER];
    if (y_r[LAST_ITER] >= 0) begin
      freq_up_r   <= z_r[LAST_ITER] + FREQ_W'(ATAN[LAST_ITER]) + FREQ_W'(ATAN[LAST_ITER+1]);
      freq_down_r <= z_r[LAST_ITER] + FREQ_W'(ATAN[LAST_ITER]) - FREQ_W'(ATAN[LAST_ITER+1]);
    end else begin
      freq_up_r   <= z_r[LAST_ITER] - FREQ_W'(ATAN[LAST_ITER]) + FREQ_W'(ATAN[LAST_ITER+1]);
      freq_down_r <= z_r[LAST_ITER] - FREQ_W'(ATAN[LAST_ITER]) - FREQ_W'(ATAN[LAST_ITER+1]);
    end
  end

  always_comb begin
    y_last = split_high(y_part_r[LAST_ITER]);
    if (zero_part_r[LAST_ITER]) begin
      freq_nxt = '0;
    end else if (y_last >= 0) begin
      freq_nxt = freq_up_r;
    end else begin
      freq_nxt = freq_down_r;
    end
  end

  // frequency register, a port write wins over an update
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      freq_r <= '0;
    end else if (i_wr) begin
      freq_r <= i_wr_data;
    end else if (update_r[LAST_STAGE]) begin
      freq_r <= freq_nxt;
    end
  end

  assign o_freq = freq_r;

  // beat tags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 1; stage <= ACC_STAGE; stage++) begin
        valid_r[stage] <= 1'b0;
      end
      for (int stage = ACC_STAGE + 1; stage <= LAST_STAGE; stage++) begin
        update_r[stage] <= 1'b0;
      end
    end else begin
      valid_r[1] <= i_valid;
      for (int stage = 2; stage <= ACC_STAGE; stage++) begin
        valid_r[stage] <= valid_r[stage-1];
      end
      update_r[ACC_STAGE+1] <= acc_update;
      for (int stage = ACC_STAGE + 2; stage <= LAST_STAGE; stage++) begin
        update_r[stage] <= update_r[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    bank_r[1] <= i_bank;
    for (int stage = 2; stage <= ACC_STAGE; stage++) begin
      bank_r[stage] <= bank_r[stage-1];
    end
  end

  // value ranges of the fourth power and the mean
  for (genvar lane = 0; lane < DIFFS; lane++) begin : g_range
    a_z4_fits :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[6] |-> z4_i_wide[lane] == SQ2_W'(Z4_W'(z4_i_wide[lane]))
        && z4_q_wide[lane] == SQ2_W'(Z4_W'(z4_q_wide[lane])))
    else $error("z4 outside Z4_W");
  end

  a_acc_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      acc_update |-> acc_i_nxt == LOOP_W'(FACC_W'(acc_i_nxt))
      && acc_q_nxt == LOOP_W'(FACC_W'(acc_q_nxt)))
  else $error("averaging register overflow");

  a_mean_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) update_r[ACC_STAGE+1] |-> follows_rule(
      acc_i_r, acc_q_r, mean_i, mean_q
  ))
  else $error("mean is not acc >> t within FMEAN_W");

  a_cordic_x_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) update_r[FOLD_STAGE+1] |-> x_r[0] >= 0)
  else $error("cordic x not positive after the fold");

  a_write_wins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr |=> freq_r == $past(i_wr_data))
  else $error("port write lost");

endmodule
