module nc_diff_decoder
  import nc_pkg::*;
#(
    parameter int LEVEL_STEPS = 7
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                                    i_valid,
    input nc_format_e                              i_fmt,
    input logic       [LANES-1:0][            1:0] i_quadrant,
    input logic       [LANES-1:0][LEVEL_STEPS-1:0] i_level_a,
    input logic       [LANES-1:0][LEVEL_STEPS-1:0] i_level_c,

    output logic [LANES-1:0][DEC_W-1:0] o_dec
);

  localparam int GRAY_W = 3;

  // level_gray is written out for 256-QAM, eight levels per half axis
  if (LEVEL_STEPS != 7) begin : g_bad_levels
    $error("nc_diff_decoder supports exactly 7 level steps");
  end

  logic [1:0] prev_quadrant_r;
  logic [LANES-1:0][1:0] prev_quadrant;
  logic [LANES-1:0][DEC_W-1:0] dec;

  // gray code of a level index given as a thermometer
  function automatic logic [GRAY_W-1:0] level_gray(logic [LEVEL_STEPS-1:0] level);
    logic [LEVEL_STEPS:1] t;
    t = level;
    return {t[4], t[2] && !t[6], (t[1] && !t[3]) || (t[5] && !t[7])};
  endfunction

  // previous symbol in stream order
  assign prev_quadrant[0] = prev_quadrant_r;
  for (genvar j = 1; j < LANES; j++) begin : g_prev
    assign prev_quadrant[j] = i_quadrant[j-1];
  end

  for (genvar j = 0; j < LANES; j++) begin : g_lane
    logic [1:0] delta;
    logic [1:0] delta_gray;
    logic [GRAY_W-1:0] gray_a;
    logic [GRAY_W-1:0] gray_c;

    assign delta = i_quadrant[j] - prev_quadrant[j];
    assign delta_gray = delta ^ (delta >> 1);
    assign gray_a = level_gray(i_level_a[j]);
    assign gray_c = level_gray(i_level_c[j]);

    always_comb begin
      case (i_fmt)
        FMT_QPSK:  dec[j] = DEC_W'(delta_gray);
        FMT_QAM16: dec[j] = DEC_W'({gray_c[0], gray_a[0], delta_gray});
        FMT_QAM64: dec[j] = DEC_W'({gray_c[1:0], gray_a[1:0], delta_gray});
        default:   dec[j] = {gray_c, gray_a, delta_gray};
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_quadrant_r <= '0;
    end else if (i_valid) begin
      prev_quadrant_r <= i_quadrant[LANES-1];
    end
  end

  always_ff @(posedge i_clk) begin
    o_dec <= dec;
  end

  // level_gray takes a thermometer code, which the slicer gives because k*D rises with k
  logic [LANES-1:0] level_a_thermometer;
  logic [LANES-1:0] level_c_thermometer;

  for (genvar j = 0; j < LANES; j++) begin : g_check
    assign level_a_thermometer[j] = (i_level_a[j] & (i_level_a[j] + 1'b1)) == '0;
    assign level_c_thermometer[j] = (i_level_c[j] & (i_level_c[j] + 1'b1)) == '0;
  end

  // one assertion covers every lane, as in the metric's cell
  a_level_a_thermometer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> &level_a_thermometer);
  a_level_c_thermometer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> &level_c_thermometer);

  a_levels_fit_format :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> (i_fmt != FMT_QPSK) || (i_level_a == '0 && i_level_c == '0));

endmodule
