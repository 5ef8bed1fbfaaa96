module nc_metric_lane
  import nc_pkg::*;
  import nc_ring_pkg::*;
  import nc_metric_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // tag of the beat in stage 1, copied for the group
    input logic i_valid,
    input logic i_bank,

    // beat input
    input logic [       MAG_W-1:0] i_mag,
    input logic [QUAD_ANGLE_W-1:0] i_theta,

    // settings of both banks for stage 1, then the copies selected for stages 2, 4 and 7
    input nc_ring_set_t   [        1:0] i_ring_set,
    input nc_cand_set_t                 i_cand_set,
    input nc_weight_set_t               i_weight_set,
    input logic           [SHIFT_W-1:0] i_root_shift,

    // shared by the cells of the lane, each one stage ahead of its reader
    output logic                                           o_valid,
    output logic            [QUAD_ANGLE_W-1:0]             o_theta,
    output nc_fold_points_t [       CANDS-1:0]             o_point,
    output logic            [       CANDS-1:0][ROOT_W-1:0] o_root,
    output logic            [       CANDS-1:0][  SA_W-1:0] o_sa,
    output logic            [       CANDS-1:0][ RAD_W-1:0] o_rad
);

  // kept as a module of its own in Verilator, to bound the size of the full-width model
  /* verilator no_inline_module */

  // beat
  logic [STAGE_ROOT:STAGE_CAND] valid_r;
  logic [MAG_W-1:0] mag_r[STAGE_CAND:STAGE_RING];
  logic [QUAD_ANGLE_W-1:0] theta_r[STAGE_WEIGHT:STAGE_RING];

  // ring select
  logic [COUNT_IN-1:0] ring_hit[2];
  logic [RING_W-1:0] ring_nxt[2];
  logic [RING_W-1:0] ring_r[2];
  logic [RING_W-1:0] ring;

  // candidate rings
  logic signed [RING_W+1:0] wanted[CANDS];
  logic [CANDS-1:0][RING_W-1:0] cand_ring;
  logic [CANDS-1:0][RING_W-1:0] geom_nxt;
  logic [CANDS-1:0][RING_W-1:0] geom_r[STAGE_WEIGHT:STAGE_CAND];
  logic [CANDS-1:0][MAG_W-1:0] radius_nxt;
  logic [CANDS-1:0][MAG_W-1:0] radius_r;

  // products and radial term
  logic [CANDS-1:0][PROD_W-1:0] prod_nxt;
  logic [CANDS-1:0][PROD_W-1:0] prod_r;
  logic [CANDS-1:0][MAG_W-1:0] dist_nxt;
  logic [CANDS-1:0][MAG_W-1:0] dist_r;
  logic [CANDS-1:0][RAD_SQ_W-1:0] rad_square;
  logic [CANDS-1:0][RAD_SQ_W-1:0] rad_shifted;
  logic [CANDS-1:0][RAD_W-1:0] rad_nxt;
  logic [CANDS-1:0][RAD_W-1:0] rad_r[STAGE_ANGLE:STAGE_RAD];

  // weight
  logic [COUNT_IN-1:0] seg_hit[CANDS];
  logic [CANDS-1:0][SEG_W-1:0] segment;
  logic signed [SLOPE_W-1:0] slope_r[CANDS];
  logic signed [OFFSET_W-1:0] offset_r[CANDS];
  logic [CANDS-1:0][PROD_W-1:0] seg_prod_r;
  nc_pwl_parts_t [CANDS-1:0] parts_r;
  logic signed [OFFSET_W-1:0] offset_late_r[CANDS];
  logic signed [PWL_ACC_W-1:0] acc[CANDS];
  logic signed [PWL_RAW_W-1:0] raw[CANDS];
  logic [CANDS-1:0][WEIGHT_W-1:0] weight_nxt;
  logic [CANDS-1:0][WEIGHT_W-1:0] weight_r;

  // root of the weight
  logic [SA_W-1:0] sa_top;
  logic [CANDS-1:0][ROOT_ARG_W-1:0] root_arg;
  logic [CANDS-1:0][ROOT_EXP_W-1:0] exponent;
  logic [CANDS-1:0][ROOT_IDX_W-1:0] index_nxt;
  logic [CANDS-1:0][ROOT_IDX_W-1:0] index_r;
  logic [CANDS-1:0][SA_W-1:0] sa_nxt;
  logic [CANDS-1:0][SA_W-1:0] sa_r[STAGE_ROOT:STAGE_ROOT_INDEX];
  logic [CANDS-1:0][ROOT_W-1:0] root_r;

  // folded points of each candidate
  nc_fold_points_t [CANDS-1:0] point_nxt;
  nc_fold_points_t [CANDS-1:0] point_r;

  // stage 1: count the thresholds of the format at or below the magnitude
  // Both banks are counted and the bank of the beat picks a count in the next stage, because the
  // tag arrives with the beat and would otherwise drive the threshold compares of every lane.
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      ring_hit[b] = '0;
      for (int i = 0; i < NUM_THR; i++) begin
        ring_hit[b][i] = i_ring_set[b].thr_used[i] && i_ring_set[b].thr[i] <= i_mag;
      end
      ring_nxt[b] = RING_W'(count_ones(ring_hit[b]));
    end
  end

  // stage 2: neighbours clipped to the format, so an edge ring stands in for a missing one
  assign ring = ring_r[i_bank];

  always_comb begin
    for (int k = 0; k < CANDS; k++) begin
      wanted[k] = $signed({2'b00, ring}) + (RING_W + 2)'(k - CAND_SPAN);
      if (wanted[k] < 0) begin
        cand_ring[k] = '0;
      end else if (wanted[k] > $signed({2'b00, i_cand_set.ring_last})) begin
        cand_ring[k] = i_cand_set.ring_last;
      end else begin
        cand_ring[k] = RING_W'(wanted[k]);
      end
      geom_nxt[k]   = RING_GEOMETRY[i_cand_set.fmt][cand_ring[k]];
      radius_nxt[k] = i_cand_set.radius[cand_ring[k]];
    end
  end

  // stage 3: p = X*m and |m - X|
  always_comb begin
    for (int k = 0; k < CANDS; k++) begin
      prod_nxt[k] = PROD_W'(radius_r[k]) * PROD_W'(mag_r[STAGE_CAND]);
      if (mag_r[STAGE_CAND] >= radius_r[k]) begin
        dist_nxt[k] = mag_r[STAGE_CAND] - radius_r[k];
      end else begin
        dist_nxt[k] = radius_r[k] - mag_r[STAGE_CAND];
      end
    end
  end

  // stage 4: radial term, pwl segment
  always_comb begin
    for (int k = 0; k < CANDS; k++) begin
      rad_square[k]  = RAD_SQ_W'(dist_r[k]) * RAD_SQ_W'(dist_r[k]);
      rad_shifted[k] = rad_square[k] >> i_weight_set.shift;
      if (rad_shifted[k] > RAD_SQ_W'(RAD_MAX)) begin
        rad_nxt[k] = RAD_W'(RAD_MAX);
      end else begin
        rad_nxt[k] = RAD_W'(rad_shifted[k]);
      end

      seg_hit[k] = '0;
      for (int s = 1; s < PWL_SEGS; s++) begin
        seg_hit[k][s] = i_weight_set.bp[s] <= prod_r[k];
      end
      segment[k] = SEG_W'(count_ones(seg_hit[k]));
    end
  end

  // stage 6: offset added, weight and clamp
  always_comb begin
    for (int k = 0; k < CANDS; k++) begin
      acc[k] = PWL_ACC_W'(offset_late_r[k]) + pwl_parts_sum(parts_r[k]);
      raw[k] = PWL_RAW_W'(acc[k] >>> SLOPE_FRAC);
      if (raw[k] < 0) begin
        weight_nxt[k] = '0;
      end else if (raw[k] > PWL_RAW_W'(WEIGHT_MAX)) begin
        weight_nxt[k] = WEIGHT_W'(WEIGHT_MAX);
      end else begin
        weight_nxt[k] = WEIGHT_W'(raw[k]);
      end
    end
  end

  // stage 7: root table index v >> 2e and shift sa, folded points of each candidate
  assign sa_top = SA_W'(SA_BASE + ((int'(i_root_shift) + 1) >> 1));

  always_comb begin
    for (int k = 0; k < CANDS; k++) begin
      root_arg[k]  = i_root_shift[0] ? {weight_r[k], 1'b0} : {1'b0, weight_r[k]};
      exponent[k]  = '0;
      index_nxt[k] = ROOT_IDX_W'(root_arg[k]);
      for (int e = 1; e <= ROOT_EXP_MAX; e++) begin
        if ((root_arg[k] >> (ROOT_IDX_W + 2 * e - 2)) != 0) begin
          exponent[k]  = ROOT_EXP_W'(e);
          index_nxt[k] = ROOT_IDX_W'(root_arg[k] >> (2 * e));
        end
      end
      sa_nxt[k] = sa_top - SA_W'(exponent[k]);

      point_nxt[k].bound = RING_FOLD_BOUND[geom_r[STAGE_WEIGHT][k]];
      for (int n = 0; n < FOLD_POINTS; n++) begin
        point_nxt[k].point[n] = RING_FOLD_POINT[geom_r[STAGE_WEIGHT][k]][n];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    ring_r <= ring_nxt;
    mag_r[STAGE_RING] <= i_mag;
    for (int stage = STAGE_RING + 1; stage <= STAGE_CAND; stage++) begin
      mag_r[stage] <= mag_r[stage-1];
    end
    theta_r[STAGE_RING] <= i_theta;
    for (int stage = STAGE_RING + 1; stage <= STAGE_WEIGHT; stage++) begin
      theta_r[stage] <= theta_r[stage-1];
    end

    geom_r[STAGE_CAND] <= geom_nxt;
    for (int stage = STAGE_CAND + 1; stage <= STAGE_WEIGHT; stage++) begin
      geom_r[stage] <= geom_r[stage-1];
    end
    radius_r <= radius_nxt;

    prod_r <= prod_nxt;
    dist_r <= dist_nxt;

    rad_r[STAGE_RAD] <= rad_nxt;
    for (int stage = STAGE_RAD + 1; stage <= STAGE_ANGLE; stage++) begin
      rad_r[stage] <= rad_r[stage-1];
    end
    seg_prod_r <= prod_r;
    for (int k = 0; k < CANDS; k++) begin
      slope_r[k]  <= $signed(i_weight_set.slope[segment[k]]);
      offset_r[k] <= $signed(i_weight_set.offset[segment[k]]);
    end

    // stage 5: slope*p in parts, which stage 6 adds to the offset
    for (int k = 0; k < CANDS; k++) begin
      parts_r[k] <= pwl_parts(slope_r[k], seg_prod_r[k]);
      offset_late_r[k] <= offset_r[k];
    end
    weight_r <= weight_nxt;

    index_r <= index_nxt;
    sa_r[STAGE_ROOT_INDEX] <= sa_nxt;
    sa_r[STAGE_ROOT] <= sa_r[STAGE_ROOT_INDEX];
    point_r <= point_nxt;
    for (int k = 0; k < CANDS; k++) begin
      root_r[k] <= ROOT[index_r[k]];
    end
  end

  // valid bits for the checks of the lane and its cells
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGE_ROOT-1:STAGE_CAND], i_valid};
    end
  end

  assign o_valid = valid_r[STAGE_ROOT];
  assign o_theta = theta_r[STAGE_WEIGHT];
  assign o_point = point_r;
  assign o_root = root_r;
  assign o_sa = sa_r[STAGE_ROOT];
  assign o_rad = rad_r[STAGE_ANGLE];

  // ring inside the format
  a_ring_in_format :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ring <= i_cand_set.ring_last)
  else $error("ring select counted a threshold outside the format");

  // one assertion per check covers every candidate, as in the cell
  logic [CANDS-1:0] cand_in_format;
  logic [CANDS-1:0] root_normal;
  logic [CANDS-1:0] sa_in_range;

  for (genvar k = 0; k < CANDS; k++) begin : g_check_cand
    assign cand_in_format[k] = cand_ring[k] <= i_cand_set.ring_last &&
        int'(cand_ring[k]) >= int'(ring) - CAND_SPAN && int'(cand_ring[k]) <= int'(ring) + CAND_SPAN;
    assign root_normal[k] = exponent[k] == 0 || index_nxt[k] >= ROOT_IDX_W'(ROOT_NORMAL_MIN);
    assign sa_in_range[k] = sa_r[STAGE_ROOT][k] >= SA_W'(SA_MIN) &&
        sa_r[STAGE_ROOT][k] <= SA_W'(SA_MAX);
  end

  // candidates inside the format and around the selected ring
  a_cand_in_format :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> &cand_in_format)
  else $error("candidate rings outside the format or the span: %b", $sampled(~cand_in_format));

  // an index taken with e > 0 has one of its two top bits set
  a_root_normal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[STAGE_ROOT_INDEX-1] |-> &root_normal)
  else $error("root index under the normal range with e > 0 in %b", $sampled(~root_normal));

  a_sa_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[STAGE_ROOT] |-> &sa_in_range)
  else $error("sa out of range in %b (%h)", $sampled(~sa_in_range), $sampled(sa_r[STAGE_ROOT]));

endmodule
