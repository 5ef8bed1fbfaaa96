module nc_eq_search_argmin
  import nc_eq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,

    input  logic [CAR_PHASES-1:0][CAR_SUM_W-1:0] i_sum,
    output logic [    PIDX_W-1:0]                o_index
);

  localparam int STAGES = 4;
  localparam int LEVEL1_NODES = CAR_PHASES / 2;
  localparam int LEVEL2_NODES = CAR_PHASES / 4;
  localparam int LEVEL3_NODES = CAR_PHASES / 8;

  typedef struct packed {
    logic [CAR_SUM_W-1:0] sum;
    logic [PIDX_W-1:0]    index;
  } node_t;

  node_t [  CAR_PHASES-1:0] leaf;
  node_t [LEVEL1_NODES-1:0] level1_r;
  node_t [LEVEL2_NODES-1:0] level2_r;
  node_t [LEVEL3_NODES-1:0] level3_r;
  logic  [LEVEL3_NODES-1:0] last_wins;
  logic  [      PIDX_W-1:0] index_nxt;
  logic  [      STAGES-1:0] valid_r;

  // the right node wins only when strictly smaller, so ties keep the lower index
  function automatic node_t pick(node_t left, node_t right);
    return (right.sum < left.sum) ? right : left;
  endfunction

  // levels 1, 2 and 3, one in each stage
  always_comb begin
    for (int phase = 0; phase < CAR_PHASES; phase++) begin
      leaf[phase].sum   = i_sum[phase];
      leaf[phase].index = PIDX_W'(phase);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int pos = 0; pos < LEVEL1_NODES; pos++) begin
      level1_r[pos] <= pick(leaf[2*pos], leaf[2*pos+1]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int pos = 0; pos < LEVEL2_NODES; pos++) begin
      level2_r[pos] <= pick(level1_r[2*pos], level1_r[2*pos+1]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int pos = 0; pos < LEVEL3_NODES; pos++) begin
      level3_r[pos] <= pick(level2_r[2*pos], level2_r[2*pos+1]);
    end
  end

  // Levels 4 and 5 compare the last four nodes in all six pairs at once. A
  // node wins when it is below every lower node and no larger than every
  // higher one, which is the tree's choice.
  always_comb begin
    for (int pos = 0; pos < LEVEL3_NODES; pos++) begin
      last_wins[pos] = 1'b1;
      for (int other = 0; other < LEVEL3_NODES; other++) begin
        if (other < pos) begin
          last_wins[pos] &= level3_r[pos].sum < level3_r[other].sum;
        end else if (other > pos) begin
          last_wins[pos] &= level3_r[pos].sum <= level3_r[other].sum;
        end
      end
    end
    index_nxt = '0;
    for (int pos = 0; pos < LEVEL3_NODES; pos++) begin
      index_nxt |= last_wins[pos] ? level3_r[pos].index : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    o_index <= index_nxt;
  end

  // lane valid, read by the assertions alone
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  if (CAR_PHASES != 32 || LEVEL3_NODES != 4) begin : g_phase_check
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
  logic [CAR_PHASES-1:0] winner_holds;

  for (genvar phase = 0; phase < CAR_PHASES; phase++) begin : g_check_min
    assign winner_holds[phase] = sum_check_r[STAGES-1][o_index] <= sum_check_r[STAGES-1][phase]
        && (!below_index[phase] || sum_check_r[STAGES-1][phase] > sum_check_r[STAGES-1][o_index]);
  end

  // one assertion covers every phase, as in the metric's cell
  a_least_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[STAGES-1] |-> &winner_holds)
  else $error("search winner is not the first least sum in phases %b", $sampled(~winner_holds));
`endif

endmodule
