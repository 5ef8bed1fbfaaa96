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

  localparam int Z_W = DIFF_W;
  localparam int Z_ROUND_W = Z_W + 1;

  localparam int SQ1_W = 2 * Z1_W + 1;
  localparam int SQ2_W = 2 * Z2_W + 1;
  localparam int Z4_RAW_W = Z4_W + 1;
  localparam int LOOP_W = FACC_W + 1;

  localparam int CORDIC_W = FMEAN_W + 2;
  localparam int FRONT_STAGES = 6;
  localparam int ACC_STAGE = FRONT_STAGES;
  localparam int LAST_ITER = FCORDIC_ITER - 3;
  localparam int LAST_STAGE = ACC_STAGE + 2 + LAST_ITER;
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
  typedef logic signed [FSUM_W-1:0] fsum_t;

  if (LAST_STAGE != EQ_FREQ_WRITE - EQ_FREQ_READ) begin : g_check_latency
    $error("nc_eq_freq: pipeline depth does not match EQ_FREQ_WRITE");
  end

  if (ATAN[FCORDIC_ITER-1] != 0) begin : g_check_iterations
    $error("nc_eq_freq: the last CORDIC iteration is dropped, so its atan must be zero");
  end

  logic                        valid_r     [           1:ACC_STAGE];
  logic                        bank_r      [           1:ACC_STAGE];
  logic                        update_r    [ACC_STAGE+1:LAST_STAGE];
  logic        [   FAVG_W-1:0] mean_favg_r;

  // fourth power by lane
  logic        [    ZSH_W-1:0] zsh;
  logic signed [Z_ROUND_W-1:0] z_half;
  logic signed [Z_ROUND_W-1:0] z_round_i_r [                 DIFFS];
  logic signed [Z_ROUND_W-1:0] z_round_q_r [                 DIFFS];
  logic        [    ZSH_W-1:0] zsh_r;
  logic signed [     Z1_W-1:0] z1_i_r      [                 DIFFS];
  logic signed [     Z1_W-1:0] z1_q_r      [                 DIFFS];
  logic signed [       Z1_W:0] z1_sum_r    [                 DIFFS];
  logic signed [       Z1_W:0] z1_diff_r   [                 DIFFS];
  logic signed [     Z2_W-1:0] z2_i_r      [                 DIFFS];
  logic signed [     Z2_W-1:0] z2_q_r      [                 DIFFS];
  logic signed [       Z2_W:0] z2_sum_r    [                 DIFFS];
  logic signed [       Z2_W:0] z2_diff_r   [                 DIFFS];
  logic signed [ Z4_RAW_W-1:0] z4_raw_i_r  [                 DIFFS];
  logic signed [ Z4_RAW_W-1:0] z4_raw_q_r  [                 DIFFS];
  logic signed [     Z4_W-1:0] z4_i_r      [                 DIFFS];
  logic signed [     Z4_W-1:0] z4_q_r      [                 DIFFS];
  logic signed [    SQ2_W-1:0] z4_i_wide   [                 DIFFS];
  logic signed [    SQ2_W-1:0] z4_q_wide   [                 DIFFS];
  fsum_t                       sum_i;
  fsum_t                       sum_q;
  fsum_t                       sum_i_r;
  fsum_t                       sum_q_r;

  // averaging register
  logic        [   FAVG_W-1:0] acc_favg;
  logic                        acc_update;
  logic signed [   LOOP_W-1:0] acc_i_nxt;
  logic signed [   LOOP_W-1:0] acc_q_nxt;
  facc_t                       acc_i_r;
  facc_t                       acc_q_r;

  // cordic
  logic signed [  FMEAN_W-1:0] mean_i;
  logic signed [  FMEAN_W-1:0] mean_q;
  coord_t                      x_r         [           0:LAST_ITER];
  coord_t                      y_r         [           0:LAST_ITER];
  logic        [   FREQ_W-1:0] z_r         [           0:LAST_ITER];
  logic                        zero_r      [           0:LAST_ITER];
  coord_t                      y_last;
  logic        [   FREQ_W-1:0] z_last;
  logic        [   FREQ_W-1:0] freq_nxt;
  logic        [   FREQ_W-1:0] freq_r;

  // input scaling of the beat, with its rounding constant
  assign zsh    = i_banks[i_bank].zsh;
  assign z_half = (zsh == '0) ? '0 : Z_ROUND_W'(1) <<< (zsh - 1'b1);

  always_ff @(posedge i_clk) begin
    zsh_r <= zsh;
  end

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
    logic signed [    SQ1_W-1:0] sq1_re;
    logic signed [    SQ1_W-1:0] sq1_im;
    logic signed [    SQ2_W-1:0] sq2_re;
    logic signed [    SQ2_W-1:0] sq2_im;
    logic signed [     Z2_W-1:0] z2_i;
    logic signed [     Z2_W-1:0] z2_q;

    assign cur_i  = i_sym_i[lane+1];
    assign cur_q  = i_sym_q[lane+1];
    assign prev_i = i_sym_i[lane];
    assign prev_q = i_sym_q[lane];

    // products and the rounding constant in one sum
    always_ff @(posedge i_clk) begin
      z_round_i_r[lane] <= Z_ROUND_W'(cur_i * prev_i) + Z_ROUND_W'(cur_q * prev_q) + z_half;
      z_round_q_r[lane] <= Z_ROUND_W'(cur_q * prev_i) - Z_ROUND_W'(cur_i * prev_q) + z_half;
    end

    // shift and saturation to z1
    always_comb begin
      z_i_scaled = z_round_i_r[lane] >>> zsh_r;
      z_q_scaled = z_round_q_r[lane] >>> zsh_r;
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

    // square to z2, then to z4, with the real part as (i + q) * (i - q)
    always_comb begin
      sq1_re = SQ1_W'(z1_sum_r[lane] * z1_diff_r[lane]);
      sq1_im = SQ1_W'(z1_i_r[lane] * z1_q_r[lane]) <<< 1;
      z2_i   = Z2_W'((sq1_re + SQ1_W'(1 << (Z2_SHIFT - 1))) >>> Z2_SHIFT);
      z2_q   = Z2_W'((sq1_im + SQ1_W'(1 << (Z2_SHIFT - 1))) >>> Z2_SHIFT);
      sq2_re = SQ2_W'(z2_sum_r[lane] * z2_diff_r[lane]);
      sq2_im = SQ2_W'(z2_i_r[lane] * z2_q_r[lane]) <<< 1;
    end

    assign z4_i_wide[lane] = (sq2_re + SQ2_W'(1 << (Z4_SHIFT - 1))) >>> Z4_SHIFT;
    assign z4_q_wide[lane] = (sq2_im + SQ2_W'(1 << (Z4_SHIFT - 1))) >>> Z4_SHIFT;

    // The z4 products are registered one bit above the rounding position and
    // rounded in the next stage, because the product and the rounding add do
    // not fit one cycle. Rounding by one bit there equals rnd(z2^2, Z4_SHIFT).
    always_ff @(posedge i_clk) begin
      z4_raw_i_r[lane] <= Z4_RAW_W'(sq2_re >>> (Z4_SHIFT - 1));
      z4_raw_q_r[lane] <= Z4_RAW_W'(sq2_im >>> (Z4_SHIFT - 1));
    end

    always_ff @(posedge i_clk) begin
      z1_i_r[lane]    <= z1_i;
      z1_q_r[lane]    <= z1_q;
      z1_sum_r[lane]  <= (Z1_W + 1)'(z1_i) + (Z1_W + 1)'(z1_q);
      z1_diff_r[lane] <= (Z1_W + 1)'(z1_i) - (Z1_W + 1)'(z1_q);
      z2_i_r[lane]    <= z2_i;
      z2_q_r[lane]    <= z2_q;
      z2_sum_r[lane]  <= (Z2_W + 1)'(z2_i) + (Z2_W + 1)'(z2_q);
      z2_diff_r[lane] <= (Z2_W + 1)'(z2_i) - (Z2_W + 1)'(z2_q);
      z4_i_r[lane]    <= Z4_W'((z4_raw_i_r[lane] + Z4_RAW_W'(1)) >>> 1);
      z4_q_r[lane]    <= Z4_W'((z4_raw_q_r[lane] + Z4_RAW_W'(1)) >>> 1);
    end
  end

  // sum over the lanes
  always_comb begin
    sum_i = '0;
    sum_q = '0;
    for (int lane = 0; lane < DIFFS; lane++) begin
      sum_i += FSUM_W'(z4_i_r[lane]);
      sum_q += FSUM_W'(z4_q_r[lane]);
    end
  end

  always_ff @(posedge i_clk) begin
    sum_i_r <= sum_i;
    sum_q_r <= sum_q;
  end

  // averaging register, holding 2^FAVG times the mean
  assign acc_favg   = i_banks[bank_r[ACC_STAGE]].favg;
  assign acc_update = valid_r[ACC_STAGE] && !i_banks[bank_r[ACC_STAGE]].fhold;

  always_comb begin
    acc_i_nxt = LOOP_W'(acc_i_r) - LOOP_W'(acc_i_r >>> acc_favg) + LOOP_W'(sum_i_r);
    acc_q_nxt = LOOP_W'(acc_q_r) - LOOP_W'(acc_q_r >>> acc_favg) + LOOP_W'(sum_q_r);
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

  always_ff @(posedge i_clk) begin
    mean_favg_r <= acc_favg;
  end

  // cordic fold to the right half-plane
  assign mean_i = FMEAN_W'(acc_i_r >>> mean_favg_r);
  assign mean_q = FMEAN_W'(acc_q_r >>> mean_favg_r);

  always_ff @(posedge i_clk) begin
    if (mean_i < 0) begin
      x_r[0] <= -CORDIC_W'(mean_i);
      y_r[0] <= -CORDIC_W'(mean_q);
      z_r[0] <= HALF_TURN;
    end else begin
      x_r[0] <= CORDIC_W'(mean_i);
      y_r[0] <= CORDIC_W'(mean_q);
      z_r[0] <= '0;
    end
    zero_r[0] <= (mean_i == '0) && (mean_q == '0);
  end

  // cordic iterations, one per stage
  for (genvar iter = 0; iter < LAST_ITER; iter++) begin : g_cordic
    always_ff @(posedge i_clk) begin
      if (y_r[iter] >= 0) begin
        x_r[iter+1] <= x_r[iter] + (y_r[iter] >>> iter);
        y_r[iter+1] <= y_r[iter] - (x_r[iter] >>> iter);
        z_r[iter+1] <= z_r[iter] + FREQ_W'(ATAN[iter]);
      end else begin
        x_r[iter+1] <= x_r[iter] - (y_r[iter] >>> iter);
        y_r[iter+1] <= y_r[iter] + (x_r[iter] >>> iter);
        z_r[iter+1] <= z_r[iter] - FREQ_W'(ATAN[iter]);
      end
      zero_r[iter+1] <= zero_r[iter];
    end
  end

  // The last stage takes y and z of iteration 13 and z alone of iteration 14.
  // Iteration 15 is left out because its atan rounds to zero.
  always_comb begin
    if (y_r[LAST_ITER] >= 0) begin
      y_last = y_r[LAST_ITER] - (x_r[LAST_ITER] >>> LAST_ITER);
      z_last = z_r[LAST_ITER] + FREQ_W'(ATAN[LAST_ITER]);
    end else begin
      y_last = y_r[LAST_ITER] + (x_r[LAST_ITER] >>> LAST_ITER);
      z_last = z_r[LAST_ITER] - FREQ_W'(ATAN[LAST_ITER]);
    end

    if (zero_r[LAST_ITER]) begin
      freq_nxt = '0;
    end else if (y_last >= 0) begin
      freq_nxt = z_last + FREQ_W'(ATAN[LAST_ITER+1]);
    end else begin
      freq_nxt = z_last - FREQ_W'(ATAN[LAST_ITER+1]);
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
        valid_r[3] |-> z4_i_wide[lane] == SQ2_W'(Z4_W'(z4_i_wide[lane]))
        && z4_q_wide[lane] == SQ2_W'(Z4_W'(z4_q_wide[lane])))
    else $error("z4 outside Z4_W");
  end

  a_acc_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      acc_update |-> acc_i_nxt == LOOP_W'(FACC_W'(acc_i_nxt))
      && acc_q_nxt == LOOP_W'(FACC_W'(acc_q_nxt)))
  else $error("averaging register overflow");

  a_mean_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      update_r[ACC_STAGE+1] |-> FACC_W'(mean_i) == (acc_i_r >>> mean_favg_r)
      && FACC_W'(mean_q) == (acc_q_r >>> mean_favg_r))
  else $error("mean outside FMEAN_W");

  a_cordic_x_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) update_r[ACC_STAGE+2] |-> x_r[0] >= 0)
  else $error("cordic x not positive after the fold");

  a_write_wins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr |=> freq_r == $past(i_wr_data))
  else $error("port write lost");

endmodule
