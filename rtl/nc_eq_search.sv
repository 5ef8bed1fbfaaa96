module nc_eq_search
  import nc_eq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                               i_valid,
    input logic                               i_bank,
    input logic [SEARCH_LANES-1:0][SYM_W-1:0] i_sym_i,
    input logic [SEARCH_LANES-1:0][SYM_W-1:0] i_sym_q,
    input logic [      FREQ_W-1:0]            i_freq,

    // the search reads the format, grid step and window half-length of a bank
    /* verilator lint_off UNUSEDSIGNAL */
    input eq_bank_t [1:0] i_banks,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                             o_valid,
    output logic                             o_bank,
    output logic [ADAPT_LANES-1:0][DD_W-1:0] o_dd_i,
    output logic [ADAPT_LANES-1:0][DD_W-1:0] o_dd_q
);

  localparam int STAGES = EQ_LAT_SEARCH;
  localparam int ROT_W = SYM_W + ROT_FRAC + 1;
  localparam int THR_W = GRID_W + 6;
  localparam int LEVELS = 8;
  localparam int ADAPT_OFFSET = ADAPT_FIRST - SEARCH_FIRST;
  localparam int POINT_MAX = 4 * (2 * LEVELS - 1) * ((1 << GRID_W) - 1);
  localparam int ROT_COPIES = 4;

  // stage of each step, counted from the input cycle
  localparam int STAGE_ROT = 6;
  localparam int STAGE_SLICE = 8;
  localparam int STAGE_DISTANCE = 9;
  localparam int STAGE_WINDOW = 11;
  localparam int STAGE_SUM = 13;
  localparam int STAGE_INDEX = 17;
  localparam int STAGE_DECIDE_SLICE = 20;

  typedef logic [LEVELS-1:1][THR_W-1:0] thr_t;
  typedef logic [LEVELS-1:0][THR_W-1:0] point_t;
  typedef logic signed [ROT_W-1:0] rot_t;

  logic   [        STAGES:1]                                valid_r;
  logic   [        STAGES:1]                                bank_r;

  rot_t   [SEARCH_LANES-1:0][ROT_COPIES-1:0]                rot_i;
  rot_t   [SEARCH_LANES-1:0][ROT_COPIES-1:0]                rot_q;
  rot_t   [ ADAPT_LANES-1:0]                                rot_i_r      [STAGE_ROT+1:STAGE_INDEX];
  rot_t   [ ADAPT_LANES-1:0]                                rot_q_r      [STAGE_ROT+1:STAGE_INDEX];
  logic   [      FREQ_W-1:0]                                freq_r       [        1:STAGE_INDEX-1];

  thr_t                                                     thr_r;
  logic   [      LEVELS-1:1]                                thr_en_r;
  point_t                                                   point_r;
  logic   [             2:0]                                car_n_r;
  thr_t                                                     dec_thr_r;
  logic   [      LEVELS-1:1]                                dec_thr_en_r;
  logic   [      GRID_W-1:0]                                dec_grid_r;

  logic   [SEARCH_LANES-1:0][CAR_PHASES-1:0][ METRIC_W-1:0] metric;
  logic   [ ADAPT_LANES-1:0][CAR_PHASES-1:0][CAR_SUM_W-1:0] sum;
  logic   [ ADAPT_LANES-1:0][    PIDX_W-1:0]                index;

  // beat valid and bank
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      bank_r  <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-1:1], i_valid};
      bank_r  <= {bank_r[STAGES-1:1], i_bank};
    end
  end

  assign o_valid = valid_r[STAGES];
  assign o_bank  = bank_r[STAGES];

  // slicer edges 8*G*j and points 4*(2m+1)*G of the beat
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic thr_t edges(eq_bank_t bank);
    for (int j = 1; j < LEVELS; j++) begin
      edges[j] = THR_W'(8 * j) * THR_W'(bank.grid);
    end
  endfunction

  function automatic logic [LEVELS-1:1] edges_used(eq_bank_t bank);
    for (int j = 1; j < LEVELS; j++) begin
      edges_used[j] = j < half_levels(bank.fmt);
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The edges, points and grid step are registered two cycles ahead of their
  // use, because the lanes take a copy of their own in between.
  always_ff @(posedge i_clk) begin
    thr_r <= edges(i_banks[bank_r[STAGE_SLICE-2]]);
    thr_en_r <= edges_used(i_banks[bank_r[STAGE_SLICE-2]]);
    for (int m = 0; m < LEVELS; m++) begin
      point_r[m] <= THR_W'(4 * (2 * m + 1)) * THR_W'(i_banks[bank_r[STAGE_DISTANCE-2]].grid);
    end
    car_n_r <= i_banks[bank_r[STAGE_WINDOW-1]].car_n;
    dec_thr_r <= edges(i_banks[bank_r[STAGE_DECIDE_SLICE-2]]);
    dec_thr_en_r <= edges_used(i_banks[bank_r[STAGE_DECIDE_SLICE-2]]);
    dec_grid_r <= i_banks[bank_r[STAGE_DECIDE_SLICE-2]].grid;
  end

  // derotation by the lane's distance from the centre lane
  for (genvar lane = 0; lane < SEARCH_LANES; lane++) begin : g_derotate
    nc_eq_search_derotate #(
        .LANE_OFFSET(SEARCH_FIRST + lane - SEARCH_CENTRE),
        .ROT_W      (ROT_W),
        .COPIES     (ROT_COPIES)
    ) u_derotate (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_valid),
        .i_freq (i_freq),
        .i_sym_i(i_sym_i[lane]),
        .i_sym_q(i_sym_q[lane]),
        .o_rot_i(rot_i[lane]),
        .o_rot_q(rot_q[lane])
    );
  end

  // metrics of the 32 test phases
  for (genvar lane = 0; lane < SEARCH_LANES; lane++) begin : g_metric
    nc_eq_search_metric #(
        .ROT_W (ROT_W),
        .THR_W (THR_W),
        .LEVELS(LEVELS),
        .COPIES(ROT_COPIES)
    ) u_metric (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_valid (valid_r[STAGE_ROT]),
        .i_rot_i (rot_i[lane]),
        .i_rot_q (rot_q[lane]),
        .i_thr   (thr_r),
        .i_thr_en(thr_en_r),
        .i_point (point_r),
        .o_metric(metric[lane])
    );
  end

  nc_eq_search_window u_window (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (valid_r[STAGE_WINDOW]),
      .i_car_n (car_n_r),
      .i_metric(metric),
      .o_sum   (sum)
  );

  for (genvar lane = 0; lane < ADAPT_LANES; lane++) begin : g_argmin
    nc_eq_search_argmin u_argmin (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(valid_r[STAGE_SUM]),
        .i_sum  (sum[lane]),
        .o_index(index[lane])
    );
  end

  // symbols and F held for the decision, F one cycle short of the lanes' own copies
  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < ADAPT_LANES; lane++) begin
      rot_i_r[STAGE_ROT+1][lane] <= rot_i[ADAPT_OFFSET+lane][0];
      rot_q_r[STAGE_ROT+1][lane] <= rot_q[ADAPT_OFFSET+lane][0];
    end
    for (int stage = STAGE_ROT + 2; stage <= STAGE_INDEX; stage++) begin
      rot_i_r[stage] <= rot_i_r[stage-1];
      rot_q_r[stage] <= rot_q_r[stage-1];
    end
    freq_r[1] <= i_freq;
    for (int stage = 2; stage < STAGE_INDEX; stage++) begin
      freq_r[stage] <= freq_r[stage-1];
    end
  end

  for (genvar lane = 0; lane < ADAPT_LANES; lane++) begin : g_decide
    nc_eq_search_decide #(
        .LANE_OFFSET(ADAPT_FIRST + lane - SEARCH_CENTRE),
        .ROT_W      (ROT_W),
        .THR_W      (THR_W),
        .LEVELS     (LEVELS)
    ) u_decide (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_valid (valid_r[STAGE_INDEX]),
        .i_index (index[lane]),
        .i_freq  (freq_r[STAGE_INDEX-1]),
        .i_rot_i (rot_i_r[STAGE_INDEX][lane]),
        .i_rot_q (rot_q_r[STAGE_INDEX][lane]),
        .i_thr   (dec_thr_r),
        .i_thr_en(dec_thr_en_r),
        .i_grid  (dec_grid_r),
        .o_dd_i  (o_dd_i[lane]),
        .o_dd_q  (o_dd_q[lane])
    );
  end

  if (STAGES != 23 || STAGE_DECIDE_SLICE + 3 != STAGES) begin : g_check_stages
    $error("nc_eq_search: the stage plan assumes a search latency of 23 cycles");
  end

  if (POINT_MAX >= 1 << THR_W || half_levels(FMT_QAM256) != LEVELS) begin : g_check_levels
    $error("nc_eq_search: edge width or level count does not match the formats");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(
      {i_bank, i_freq, i_sym_i, i_sym_q, i_banks[i_bank]}
  ))
  else $error("search input unknown for a valid beat");

endmodule
