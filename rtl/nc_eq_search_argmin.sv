module nc_eq_search_argmin
  import nc_eq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,

    input  logic [CAR_PHASES-1:0][CAR_SUM_W-1:0] i_sum,
    output logic [    PIDX_W-1:0]                o_index
);

  localparam int STAGES = 3;
  localparam int STAGE1_NODES = CAR_PHASES / 4;
  localparam int STAGE2_NODES = CAR_PHASES / 16;

  typedef struct packed {
    logic [CAR_SUM_W-1:0] sum;
    logic [PIDX_W-1:0]    index;
  } node_t;

  node_t [  CAR_PHASES-1:0] level12;
  node_t [STAGE1_NODES-1:0] level34;
  node_t [STAGE1_NODES-1:0] stage1_r;
  node_t [STAGE2_NODES-1:0] stage2_r;
  logic  [      STAGES-1:0] valid_r;

  // the right node wins only when strictly smaller, so ties keep the lower index
  function automatic node_t pick(node_t left, node_t right);
    return (right.sum < left.sum) ? right : left;
  endfunction

  // levels 1 and 2
  always_comb begin
    for (int phase = 0; phase < CAR_PHASES; phase++) begin
      level12[phase] = '{sum: i_sum[phase], index: PIDX_W'(phase)};
    end
    for (int width = CAR_PHASES / 2; width >= STAGE1_NODES; width /= 2) begin
      for (int pos = 0; pos < width; pos++) begin
        level12[pos] = pick(level12[2*pos], level12[2*pos+1]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    stage1_r <= level12[STAGE1_NODES-1:0];
  end

  // levels 3 and 4
  always_comb begin
    level34 = stage1_r;
    for (int width = STAGE1_NODES / 2; width >= STAGE2_NODES; width /= 2) begin
      for (int pos = 0; pos < width; pos++) begin
        level34[pos] = pick(level34[2*pos], level34[2*pos+1]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    stage2_r <= level34[STAGE2_NODES-1:0];
  end

  // level 5
  always_ff @(posedge i_clk) begin
    o_index <= (stage2_r[1].sum < stage2_r[0].sum) ? stage2_r[1].index : stage2_r[0].index;
  end

  // lane valid, read by the assertions alone
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  if (CAR_PHASES != 32) begin : g_phase_check
    $error("nc_eq_search_argmin: the stage split assumes 32 test phases");
  end

`ifndef SYNTHESIS
  logic [CAR_PHASES-1:0][CAR_SUM_W-1:0] sum_check_r[STAGES];
  logic [CAR_PHASES-1:0] below_index;

  assign below_index = ~({CAR_PHASES{1'b1}} << o_index);

  always_ff @(posedge i_clk) begin
    sum_check_r[0] <= i_sum;
    for (int stage = 1; stage < STAGES; stage++) begin
      sum_check_r[stage] <= sum_check_r[stage-1];
    end
  end

  // the winner is no larger than any phase and smaller than every lower phase
  for (genvar phase = 0; phase < CAR_PHASES; phase++) begin : g_check_min
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[STAGES-1] |-> sum_check_r[STAGES-1][o_index] <= sum_check_r[STAGES-1][phase]
        && (!below_index[phase] || sum_check_r[STAGES-1][phase] > sum_check_r[STAGES-1][o_index]))
    else $error("search winner is not the lowest index of the least sum");
  end
`endif

endmodule
