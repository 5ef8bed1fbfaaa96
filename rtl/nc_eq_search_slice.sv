module nc_eq_search_slice
  import nc_eq_pkg::*;
#(
    parameter int SYM_IN_W = SYM_W + ROT_FRAC + 1,
    parameter int THR_W    = GRID_W + 6,
    parameter int LEVELS   = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,

    input logic signed [SYM_IN_W-1:0] i_sym_i,
    input logic signed [SYM_IN_W-1:0] i_sym_q,

    input logic [LEVELS-1:1][THR_W-1:0] i_thr,
    input logic [LEVELS-1:1]            i_thr_en,

    output logic [$clog2(LEVELS)-1:0] o_level_i,
    output logic [$clog2(LEVELS)-1:0] o_level_q,
    output logic                      o_neg_i,
    output logic                      o_neg_q
);

  localparam int LEVEL_W = $clog2(LEVELS);
  localparam int MAG_W = SYM_IN_W - 1;
  localparam logic signed [SYM_IN_W-1:0] SYM_MIN = {1'b1, {(SYM_IN_W - 1) {1'b0}}};

  logic [  MAG_W-1:0] mag_i;
  logic [  MAG_W-1:0] mag_q;
  logic [ LEVELS-1:1] above_i;
  logic [ LEVELS-1:1] above_q;
  logic [LEVEL_W-1:0] level_i_nxt;
  logic [LEVEL_W-1:0] level_q_nxt;

  logic               valid_r;
  logic [ LEVELS-1:1] above_i_r;
  logic [ LEVELS-1:1] above_q_r;

  // magnitude against the level edges 8*G*j
  always_comb begin
    mag_i = MAG_W'(i_sym_i < 0 ? -i_sym_i : i_sym_i);
    mag_q = MAG_W'(i_sym_q < 0 ? -i_sym_q : i_sym_q);
    level_i_nxt = '0;
    level_q_nxt = '0;
    for (int j = 1; j < LEVELS; j++) begin
      above_i[j]  = i_thr_en[j] && THR_W'(mag_i) >= i_thr[j];
      above_q[j]  = i_thr_en[j] && THR_W'(mag_q) >= i_thr[j];
      level_i_nxt = level_i_nxt + LEVEL_W'(above_i[j]);
      level_q_nxt = level_q_nxt + LEVEL_W'(above_q[j]);
    end
  end

  always_ff @(posedge i_clk) begin
    o_level_i <= level_i_nxt;
    o_level_q <= level_q_nxt;
    o_neg_i   <= i_sym_i < 0;
    o_neg_q   <= i_sym_q < 0;
    above_i_r <= above_i;
    above_q_r <= above_q;
  end

  // symbol valid, read by the assertions alone
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_valid;
    end
  end

`ifndef SYNTHESIS
  // the edges rise with j, so the levels passed form a thermometer code
  logic levels_broken;
  logic input_at_limit;

  assign levels_broken = valid_r
      && (((above_i_r >> 1) & ~above_i_r) != '0 || ((above_q_r >> 1) & ~above_q_r) != '0);
  assign input_at_limit = i_valid && (i_sym_i == SYM_MIN || i_sym_q == SYM_MIN);

  // Both checks share one assertion, because the simulator spends about a microsecond a
  // cycle on each instance and every lane and test phase has its own slicer.
  a_slicer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !levels_broken && !input_at_limit)
  else $error("slicer levels broken, input at limit %b", $sampled({levels_broken, input_at_limit}));
`endif

endmodule
