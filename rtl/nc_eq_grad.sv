module nc_eq_grad
  import nc_eq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // input window of the adaptation lanes, beat e in cycle e+1
    input logic [WIN_SAMPLES-1:0][SYM_W-1:0] i_win_x_i,
    input logic [WIN_SAMPLES-1:0][SYM_W-1:0] i_win_x_q,
    input logic [WIN_SAMPLES-1:0][SYM_W-1:0] i_win_y_i,
    input logic [WIN_SAMPLES-1:0][SYM_W-1:0] i_win_y_q,

    // errors of beat e in cycle e+32
    input logic                              i_valid,
    input logic                              i_bank,
    input logic [ADAPT_LANES-1:0][ERR_W-1:0] i_err_x_i,
    input logic [ADAPT_LANES-1:0][ERR_W-1:0] i_err_x_q,
    input logic [ADAPT_LANES-1:0][ERR_W-1:0] i_err_y_i,
    input logic [ADAPT_LANES-1:0][ERR_W-1:0] i_err_y_q,

    input eq_bank_t [1:0] i_banks,

    output logic      o_valid,
    output logic      o_bank,
    output logic      o_suspend,
    output logic      o_los_x,
    output logic      o_los_y,
    output grad_set_t o_grad
);

  // The window written in cycle e+1 is read in cycle e+33. It is registered
  // twice, so it meets the registered errors in cycle e+36, and the input
  // power starts from the first of the two registers.
  localparam int ERR_CYCLE = EQ_LAT_FIR + EQ_LAT_ERR;
  localparam int READ_LAG = ERR_CYCLE - 3;
  localparam int PTR_W = $clog2(EQ_DELAY_DEPTH);
  localparam int WORD_W = EQ_POLS * WIN_SAMPLES * $bits(csym_t);

  // gradient adder tree: lanes in groups of four, then the total
  localparam int TERM_W = ERR_W + SYM_W + 1;
  localparam int QUADS = (ADAPT_LANES + 3) / 4;
  localparam int QUAD_W = TERM_W + 2;

  // input power over samples 2*A0 .. 2*A1+1, window index EQ_HIST onwards
  localparam int POWER_TERMS = 2 * ADAPT_LANES;
  localparam int POWER_QUADS = (POWER_TERMS + 3) / 4;
  localparam int POWER_GROUPS = (POWER_QUADS + 3) / 4;
  localparam int SQUARE_W = 2 * SYM_W;
  localparam int POWER_QUAD_W = SQUARE_W + 2;
  localparam int POWER_GROUP_W = POWER_QUAD_W + 2;
  localparam int POWER_W = POWER_GROUP_W + 1;

  if (EQ_DELAY_DEPTH != (1 << PTR_W) || READ_LAG < 1 || READ_LAG >= EQ_DELAY_DEPTH)
  begin : g_check_delay
    $error("nc_eq_grad: the delay line needs a power-of-two depth above the read lag");
  end
  if (TERM_W + $clog2(ADAPT_LANES) > GRAD_W || QUADS > 4) begin : g_check_grad
    $error("nc_eq_grad: the gradient sum does not fit the tree or GRAD_W");
  end
  if (POWER_GROUPS > 2 || POWER_W > LOS_W) begin : g_check_power
    $error("nc_eq_grad: the power sum does not fit the tree or LOS_W");
  end

  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [WORD_W-1:0] wr_word;
  logic [WORD_W-1:0] rd_word;
  csym_t [EQ_POLS-1:0][WIN_SAMPLES-1:0] win_read_r;
  csym_t [EQ_POLS-1:0][WIN_SAMPLES-1:0] win_r;
  cerr_t [EQ_POLS-1:0][ADAPT_LANES-1:0] err_r;

  logic [3:0] valid_r;
  logic [3:0] bank_r;

  logic signed [TERM_W-1:0] re_re_nxt[EQ_FILTERS][EQ_TAPS][ADAPT_LANES];
  logic signed [TERM_W-1:0] im_im_nxt[EQ_FILTERS][EQ_TAPS][ADAPT_LANES];
  logic signed [TERM_W-1:0] im_re_nxt[EQ_FILTERS][EQ_TAPS][ADAPT_LANES];
  logic signed [TERM_W-1:0] re_im_nxt[EQ_FILTERS][EQ_TAPS][ADAPT_LANES];
  logic signed [TERM_W-1:0] re_re_r[EQ_FILTERS][EQ_TAPS][ADAPT_LANES];
  logic signed [TERM_W-1:0] im_im_r[EQ_FILTERS][EQ_TAPS][ADAPT_LANES];
  logic signed [TERM_W-1:0] im_re_r[EQ_FILTERS][EQ_TAPS][ADAPT_LANES];
  logic signed [TERM_W-1:0] re_im_r[EQ_FILTERS][EQ_TAPS][ADAPT_LANES];
  logic signed [QUAD_W-1:0] quad_re_nxt[EQ_FILTERS][EQ_TAPS][QUADS];
  logic signed [QUAD_W-1:0] quad_im_nxt[EQ_FILTERS][EQ_TAPS][QUADS];
  logic signed [QUAD_W-1:0] quad_re_r[EQ_FILTERS][EQ_TAPS][QUADS];
  logic signed [QUAD_W-1:0] quad_im_r[EQ_FILTERS][EQ_TAPS][QUADS];
  grad_set_t grad_nxt;
  grad_set_t grad_r;

  logic [SQUARE_W-1:0] square_r[EQ_POLS][POWER_TERMS];
  logic [POWER_QUAD_W-1:0] power_quad_nxt[EQ_POLS][POWER_QUADS];
  logic [POWER_QUAD_W-1:0] power_quad_r[EQ_POLS][POWER_QUADS];
  logic [POWER_GROUP_W-1:0] power_group_nxt[EQ_POLS][POWER_GROUPS];
  logic [POWER_GROUP_W-1:0] power_group_r[EQ_POLS][POWER_GROUPS];
  logic [POWER_W-1:0] power[EQ_POLS];
  logic [LOS_W-1:0] los_thr;
  logic [EQ_POLS-1:0] los_r;

  function automatic logic signed [TERM_W-1:0] mul(err_t error, sym_t sample);
    return TERM_W'(error) * TERM_W'(sample);
  endfunction

  function automatic logic signed [SQUARE_W:0] square(sym_t sample);
    return (SQUARE_W + 1)'(sample) * (SQUARE_W + 1)'(sample);
  endfunction

  // delay line pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= PTR_W'(EQ_DELAY_DEPTH - READ_LAG);
    end else begin
      wr_ptr_r <= wr_ptr_r + 1'b1;
      rd_ptr_r <= rd_ptr_r + 1'b1;
    end
  end

  assign wr_word = {i_win_y_q, i_win_y_i, i_win_x_q, i_win_x_i};

  // The line is idle in reset because the pointers may be equal before it.
  nc_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(EQ_DELAY_DEPTH)
  ) u_delay (
      .i_clk    (i_clk),
      .i_wr_en  (i_rst_n),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data(wr_word),
      .i_rd_en  (i_rst_n),
      .i_rd_addr(rd_ptr_r),
      .o_rd_data(rd_word)
  );

  // window back in polarization and sample order
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < WIN_SAMPLES; s++) begin
      win_read_r[0][s].re <= rd_word[(0*WIN_SAMPLES+s)*SYM_W+:SYM_W];
      win_read_r[0][s].im <= rd_word[(1*WIN_SAMPLES+s)*SYM_W+:SYM_W];
      win_read_r[1][s].re <= rd_word[(2*WIN_SAMPLES+s)*SYM_W+:SYM_W];
      win_read_r[1][s].im <= rd_word[(3*WIN_SAMPLES+s)*SYM_W+:SYM_W];
    end
  end

  always_ff @(posedge i_clk) begin
    win_r <= win_read_r;
    for (int k = 0; k < ADAPT_LANES; k++) begin
      err_r[0][k].re <= i_err_x_i[k];
      err_r[0][k].im <= i_err_x_q[k];
      err_r[1][k].re <= i_err_y_i[k];
      err_r[1][k].im <= i_err_y_q[k];
    end
  end

  // valid and bank of the beat through the four stages
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    bank_r <= {bank_r[2:0], i_bank};
  end

  // Products of the terms e_a[k] * conj(b[2k+1-n]), (er*br + ei*bi) +
  // j(ei*br - er*bi). They are registered apart and summed in pairs in the lane
  // sum, because a product and a pair sum do not fit one cycle.
  always_comb begin
    for (int f = 0; f < EQ_FILTERS; f++) begin
      for (int n = 0; n < EQ_TAPS; n++) begin
        for (int k = 0; k < ADAPT_LANES; k++) begin
          cerr_t error;
          csym_t sample;

          error = err_r[f/EQ_POLS][k];
          sample = win_r[f%EQ_POLS][2*k+EQ_HIST+1-n];
          re_re_nxt[f][n][k] = mul(error.re, sample.re);
          im_im_nxt[f][n][k] = mul(error.im, sample.im);
          im_re_nxt[f][n][k] = mul(error.im, sample.re);
          re_im_nxt[f][n][k] = mul(error.re, sample.im);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    re_re_r <= re_re_nxt;
    im_im_r <= im_im_nxt;
    im_re_r <= im_re_nxt;
    re_im_r <= re_im_nxt;
  end

  // sum over the lanes
  always_comb begin
    for (int f = 0; f < EQ_FILTERS; f++) begin
      for (int n = 0; n < EQ_TAPS; n++) begin
        for (int q = 0; q < QUADS; q++) begin
          quad_re_nxt[f][n][q] = '0;
          quad_im_nxt[f][n][q] = '0;
          for (int k = 4 * q; k < 4 * q + 4 && k < ADAPT_LANES; k++) begin
            quad_re_nxt[f][n][q] += QUAD_W'(re_re_r[f][n][k]) + QUAD_W'(im_im_r[f][n][k]);
            quad_im_nxt[f][n][q] += QUAD_W'(im_re_r[f][n][k]) - QUAD_W'(re_im_r[f][n][k]);
          end
        end

        grad_nxt[f][n].re = '0;
        grad_nxt[f][n].im = '0;
        for (int q = 0; q < QUADS; q++) begin
          grad_nxt[f][n].re += GRAD_W'(quad_re_r[f][n][q]);
          grad_nxt[f][n].im += GRAD_W'(quad_im_r[f][n][q]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    quad_re_r <= quad_re_nxt;
    quad_im_r <= quad_im_nxt;
    grad_r <= grad_nxt;
  end

  // input power: squares, groups of four, groups of sixteen, then the total
  always_comb begin
    for (int b = 0; b < EQ_POLS; b++) begin
      for (int q = 0; q < POWER_QUADS; q++) begin
        power_quad_nxt[b][q] = '0;
        for (int s = 4 * q; s < 4 * q + 4 && s < POWER_TERMS; s++) begin
          power_quad_nxt[b][q] += POWER_QUAD_W'(square_r[b][s]);
        end
      end

      for (int g = 0; g < POWER_GROUPS; g++) begin
        power_group_nxt[b][g] = '0;
        for (int q = 4 * g; q < 4 * g + 4 && q < POWER_QUADS; q++) begin
          power_group_nxt[b][g] += POWER_GROUP_W'(power_quad_r[b][q]);
        end
      end

      power[b] = '0;
      for (int g = 0; g < POWER_GROUPS; g++) begin
        power[b] += POWER_W'(power_group_r[b][g]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < EQ_POLS; b++) begin
      for (int s = 0; s < POWER_TERMS; s++) begin
        square_r[b][s] <=
            SQUARE_W'(square(win_read_r[b][EQ_HIST+s].re) + square(win_read_r[b][EQ_HIST+s].im));
      end
    end
    power_quad_r  <= power_quad_nxt;
    power_group_r <= power_group_nxt;
  end

  // threshold of the beat's bank, read in cycle e+35
  assign los_thr = i_banks[bank_r[2]].los_thr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      los_r <= '0;
    end else begin
      for (int b = 0; b < EQ_POLS; b++) begin
        los_r[b] <= valid_r[2] && (LOS_W'(power[b]) < los_thr);
      end
    end
  end

  assign o_valid   = valid_r[3];
  assign o_bank    = bank_r[3];
  assign o_los_x   = los_r[0];
  assign o_los_y   = los_r[1];
  assign o_suspend = |los_r;
  assign o_grad    = grad_r;

  // the read pointer trails the write pointer by the read lag in every cycle
  a_pointer_distance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_ptr_r - rd_ptr_r == PTR_W'(READ_LAG))
  else $error("delay line pointers out of step");

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_valid, valid_r}))
  else $error("unknown valid in the gradient pipeline");

  a_los_with_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_los_x || o_los_y) |-> o_valid)
  else $error("loss of signal flagged without a beat");

  a_window_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(
      {win_read_r, i_err_x_i, i_err_x_q, i_err_y_i, i_err_y_q}
  ))
  else $error("unknown window or error of a valid beat");

  a_grad_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(
      {o_grad, o_bank}
  ))
  else $error("unknown gradient of a valid beat");

endmodule
