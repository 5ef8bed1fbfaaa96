module nc_metric_cell
  import nc_pkg::*;
  import nc_ring_pkg::*;
  import nc_metric_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // tied to a constant, so that one cell module serves every test phase
    input logic [PIDX_W-1:0] i_phase,

    // lane values, each one stage ahead of its reader
    input logic                                           i_valid,
    input logic            [QUAD_ANGLE_W-1:0]             i_theta,
    input nc_fold_points_t [       CANDS-1:0]             i_point,
    input logic            [       CANDS-1:0][ROOT_W-1:0] i_root,
    input logic            [       CANDS-1:0][  SA_W-1:0] i_sa,
    input logic            [       CANDS-1:0][ RAD_W-1:0] i_rad,

    output logic [METRIC_W-1:0] o_metric
);

  // kept as a module of its own in Verilator, which otherwise flattens 4,096 copies per polarization
  /* verilator no_inline_module */

  localparam int MIN_PAD = 4 * MIN_GROUPS;
  localparam int STEP_W = QUAD_ANGLE_W - PIDX_W;

  // folded angle and distance to the nearest point
  logic [QUAD_ANGLE_W-1:0]                      phi;
  logic [      FOLD_W-1:0]                      fold_nxt;
  logic [      FOLD_W-1:0]                      fold_r;
  logic [       CANDS-1:0][         FOLD_W-1:0] nearest;
  logic [       CANDS-1:0][         FOLD_W-1:0] dtheta;
  logic [       CANDS-1:0][  DTHETA_USED_W-1:0] dtheta_nxt;
  logic [       CANDS-1:0][  DTHETA_USED_W-1:0] dtheta_r;

  // angular term and candidate metrics
  logic [       CANDS-1:0][ANGLE_PRODUCT_W-1:0] angle_product;
  logic [       CANDS-1:0][ANGLE_PRODUCT_W-1:0] angle_scaled;
  logic [       CANDS-1:0][            A_W-1:0] a_nxt;
  logic [       CANDS-1:0][            A_W-1:0] a_r;
  logic [       CANDS-1:0][         A_SQ_W-1:0] a_square;
  logic [       CANDS-1:0][     CAND_SUM_W-1:0] sum;
  logic [       CANDS-1:0][       METRIC_W-1:0] cand_nxt;
  logic [       CANDS-1:0][       METRIC_W-1:0] cand_r;

  // smallest candidate
  logic [     MIN_PAD-1:0][       METRIC_W-1:0] padded;
  logic [2*MIN_GROUPS-1:0][       METRIC_W-1:0] pair;
  logic [  MIN_GROUPS-1:0][       METRIC_W-1:0] group_nxt;
  logic [  MIN_GROUPS-1:0][       METRIC_W-1:0] group_r;
  logic [    METRIC_W-1:0]                      best;
  logic [    METRIC_W-1:0]                      metric_r;

  function automatic logic [METRIC_W-1:0] smaller(input logic [METRIC_W-1:0] a,
                                                  input logic [METRIC_W-1:0] b);
    return (b < a) ? b : a;
  endfunction

  // stage 7: test phase removed inside the quadrant, folded about the half quadrant
  assign phi = i_theta - {i_phase, STEP_W'(0)};
  assign fold_nxt = (phi > QUAD_ANGLE_W'(DTHETA_MAX)) ? -phi : phi;

  // stage 8: nearest of the points at or below the fold, low bits of the distance dropped
  always_comb begin
    for (int k = 0; k < CANDS; k++) begin
      nearest[k] = (fold_r > i_point[k].bound) ? i_point[k].point[1] : i_point[k].point[0];
      if (fold_r >= nearest[k]) begin
        dtheta[k] = fold_r - nearest[k];
      end else begin
        dtheta[k] = nearest[k] - fold_r;
      end
      dtheta_nxt[k] = dtheta[k][FOLD_W-1:DT_DROP];
    end
  end

  // stage 9: a = min((root*dtheta) >> sa, A_MAX)
  always_comb begin
    for (int k = 0; k < CANDS; k++) begin
      angle_product[k] = ANGLE_PRODUCT_W'(i_root[k]) * ANGLE_PRODUCT_W'(dtheta_r[k]);
      angle_scaled[k]  = angle_product[k] >> i_sa[k];
      if (angle_scaled[k] > ANGLE_PRODUCT_W'(A_MAX)) begin
        a_nxt[k] = A_W'(A_MAX);
      end else begin
        a_nxt[k] = A_W'(angle_scaled[k]);
      end
    end
  end

  // stage 10: rad + a^2, saturated
  always_comb begin
    for (int k = 0; k < CANDS; k++) begin
      a_square[k] = A_SQ_W'(a_r[k]) * A_SQ_W'(a_r[k]);
      sum[k] = CAND_SUM_W'(i_rad[k]) + CAND_SUM_W'(a_square[k] >> (2 * A_FRAC));
      if (sum[k] > CAND_SUM_W'(METRIC_MAX)) begin
        cand_nxt[k] = METRIC_W'(METRIC_MAX);
      end else begin
        cand_nxt[k] = METRIC_W'(sum[k]);
      end
    end
  end

  // stages 11 and 12: min tree, padded with the largest metric
  always_comb begin
    padded = '1;
    for (int k = 0; k < CANDS; k++) begin
      padded[k] = cand_r[k];
    end
    for (int g = 0; g < MIN_GROUPS; g++) begin
      pair[2*g] = smaller(padded[4*g], padded[4*g+1]);
      pair[2*g+1] = smaller(padded[4*g+2], padded[4*g+3]);
      group_nxt[g] = smaller(pair[2*g], pair[2*g+1]);
    end
  end

  always_comb begin
    best = group_r[0];
    for (int g = 1; g < MIN_GROUPS; g++) begin
      best = smaller(best, group_r[g]);
    end
  end

  always_ff @(posedge i_clk) begin
    fold_r   <= fold_nxt;
    dtheta_r <= dtheta_nxt;
    a_r      <= a_nxt;
    cand_r   <= cand_nxt;
    group_r  <= group_nxt;
    metric_r <= best;
  end

  assign o_metric = metric_r;

  // One assertion covers every candidate of the cell. The simulator spends about a microsecond
  // a cycle on each assertion instance, and the full-size top has 8,192 cells.
  logic [CANDS-1:0] dtheta_in_range;
  logic [CANDS-1:0] a_in_range;

  for (genvar k = 0; k < CANDS; k++) begin : g_check_cand
    assign dtheta_in_range[k] = dtheta_r[k] <= DTHETA_USED_W'(DTHETA_USED_MAX);
    assign a_in_range[k] = a_r[k] <= A_W'(A_MAX);
  end

  // nearest point never more than half a quadrant away
  a_dtheta_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> &dtheta_in_range)
  else $error("phase %0d: angle distance out of range in %b", i_phase, $sampled(~dtheta_in_range));

  a_angle_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |=> &a_in_range)
  else $error("phase %0d: a above A_MAX in %b (%h)", i_phase, $sampled(~a_in_range), $sampled(a_r));

endmodule
