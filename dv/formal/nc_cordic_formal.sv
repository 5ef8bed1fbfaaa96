module nc_cordic_formal
  import nc_pkg::*;
(
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_valid,
    input logic signed [SYM_W-1:0] i_sym_i,
    input logic signed [SYM_W-1:0] i_sym_q
);

  // The output holds a symbol from the ports once the pipeline has shifted
  // for LAT_POLAR cycles. Its registers are not reset, so an earlier output
  // comes from the power-up state.
  localparam int FILL_W = $clog2(LAT_POLAR + 1);
  localparam logic [MAG_W-1:0] MAG_MAX = '1;

  // the saturated corners, such as (-256, -256), give the largest magnitude
  localparam logic [MAG_W-1:0] CORNER_MAG = MAG_W'(597);

  logic [  MAG_W-1:0] mag;
  logic [ANGLE_W-1:0] angle;
  logic [ FILL_W-1:0] fill_r;
  logic               filled;
  logic               init_r = 1'b1;

  nc_cordic u_cordic (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_sym_i(i_sym_i),
      .i_sym_q(i_sym_q),
      .o_mag  (mag),
      .o_angle(angle)
  );

  // reset in the first cycle
  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  // cycles since reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r <= '0;
    end else if (!filled) begin
      fill_r <= fill_r + 1'b1;
    end
  end

  assign filled = fill_r == FILL_W'(LAT_POLAR);

  // the clamp, which would give MAG_MAX, is never taken
  always_comb begin
    if (!init_r && filled) begin
      assert (mag < MAG_MAX);
    end
  end

  // reachability of the largest magnitude
  always_comb begin
    if (!init_r && filled) begin
      cover (mag == CORNER_MAG);
    end
  end

endmodule
