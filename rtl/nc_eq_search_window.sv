module nc_eq_search_window
  import nc_eq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,

    input logic [             2:0]                               i_car_n,
    input logic [SEARCH_LANES-1:0][CAR_PHASES-1:0][METRIC_W-1:0] i_metric,

    output logic [ADAPT_LANES-1:0][CAR_PHASES-1:0][CAR_SUM_W-1:0] o_sum
);

  localparam int SPAN = ADAPT_LANES + 2 * CAR_N_MAX;
  localparam int SPAN_FIRST = ADAPT_FIRST - CAR_N_MAX;
  localparam int TERMS = CAR_N_MAX + 1;
  localparam int PARTS = TERMS / 2;
  localparam int TERM_W = METRIC_W + 1;
  localparam int PART_W = METRIC_W + 2;

  typedef logic [PART_W-1:0] part_t;

  logic  [       SPAN-1:0][CAR_PHASES-1:0][ METRIC_W-1:0] span;
  logic  [    CAR_N_MAX:1]                                used;
  part_t [ADAPT_LANES-1:0][CAR_PHASES-1:0][    PARTS-1:0] part;
  part_t [ADAPT_LANES-1:0][CAR_PHASES-1:0][    PARTS-1:0] part_r;
  logic  [ADAPT_LANES-1:0][CAR_PHASES-1:0][CAR_SUM_W-1:0] sum;

  // lanes outside the search lanes count as zero, which clips the windows
  always_comb begin
    for (int pos = 0; pos < SPAN; pos++) begin
      if (SPAN_FIRST + pos >= SEARCH_FIRST && SPAN_FIRST + pos <= SEARCH_LAST) begin
        span[pos] = i_metric[SPAN_FIRST+pos-SEARCH_FIRST];
      end else begin
        span[pos] = '0;
      end
    end
    for (int offset = 1; offset <= CAR_N_MAX; offset++) begin
      used[offset] = 3'(offset) <= i_car_n;
    end
  end

  // The centre and the pairs at distances 1 .. 7 make eight terms, which are
  // added in pairs in the first stage and in a two-level tree in the second.
  always_comb begin
    for (int lane = 0; lane < ADAPT_LANES; lane++) begin
      for (int phase = 0; phase < CAR_PHASES; phase++) begin
        logic [TERMS-1:0][TERM_W-1:0] term;

        term[0] = TERM_W'(span[lane+CAR_N_MAX][phase]);
        for (int offset = 1; offset <= CAR_N_MAX; offset++) begin
          term[offset] = used[offset] ? TERM_W'(span[lane+CAR_N_MAX-offset][phase])
              + TERM_W'(span[lane+CAR_N_MAX+offset][phase]) : '0;
        end
        for (int index = 0; index < PARTS; index++) begin
          part[lane][phase][index] = PART_W'(term[2*index]) + PART_W'(term[2*index+1]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    part_r <= part;
  end

  always_comb begin
    for (int lane = 0; lane < ADAPT_LANES; lane++) begin
      for (int phase = 0; phase < CAR_PHASES; phase++) begin
        sum[lane][phase] = (CAR_SUM_W'(part_r[lane][phase][0]) + CAR_SUM_W'(part_r[lane][phase][1]))
            + (CAR_SUM_W'(part_r[lane][phase][2]) + CAR_SUM_W'(part_r[lane][phase][3]));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_sum <= sum;
  end

  if (PARTS != 4 || TERMS != 2 * PARTS || PART_W + 2 > CAR_SUM_W) begin : g_check_terms
    $error("nc_eq_search_window: the adder tree assumes eight terms of a 16-bit sum");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(i_car_n))
  else $error("window half-length unknown for a valid beat");

endmodule
