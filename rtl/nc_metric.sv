module nc_metric
  import nc_pkg::*;
  import nc_ring_pkg::*;
  import nc_metric_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input nc_bank_t [1:0] i_bank,

    input nc_tag_t                          i_tag,
    input logic    [LANES-1:0][  MAG_W-1:0] i_mag,
    // the quadrant bits are not needed, because every ring is symmetric about the quadrant edge
    /* verilator lint_off UNUSEDSIGNAL */
    input logic    [LANES-1:0][ANGLE_W-1:0] i_angle,
    /* verilator lint_on UNUSEDSIGNAL */

    output nc_tag_t                                       o_tag,
    output logic    [LANES-1:0][PHASES-1:0][METRIC_W-1:0] o_metric
);

  if (LAT_METRIC != STAGE_OUT) begin : g_check_latency
    $error("nc_metric: the pipeline has STAGE_OUT stages");
  end

  // the lane and cell code registers each step exactly one stage after the one it reads
  if (STAGE_CAND != STAGE_RING + 1 || STAGE_PRODUCT != STAGE_CAND + 1 ||
      STAGE_RAD != STAGE_PRODUCT + 1 || STAGE_SEGMENT != STAGE_PRODUCT + 1 ||
      STAGE_PWL_MUL != STAGE_SEGMENT + 1 || STAGE_WEIGHT != STAGE_PWL_MUL + 1 ||
      STAGE_ROOT_INDEX != STAGE_WEIGHT + 1 || STAGE_FOLD != STAGE_ROOT_INDEX ||
      STAGE_ROOT != STAGE_ROOT_INDEX + 1 || STAGE_DTHETA != STAGE_FOLD + 1 ||
      STAGE_ANGLE != STAGE_ROOT + 1 || STAGE_ANGLE != STAGE_DTHETA + 1 ||
      STAGE_SUM != STAGE_ANGLE + 1 || STAGE_MIN != STAGE_SUM + 1 ||
      STAGE_OUT != STAGE_MIN + 1) begin : g_check_stages
    $error("nc_metric: stage numbers do not match the lane and cell pipelines");
  end

  if (GROUPS * GROUP_LANES != LANES) begin : g_check_groups
    $error("nc_metric: LANES must be a multiple of GROUP_LANES");
  end

  if ((1 << PIDX_W) != PHASES || PHASE_STEP != (1 << (QUAD_ANGLE_W - PIDX_W))) begin : g_check_phases
    $error("nc_metric: test phase b must be the quadrant angle b << (QUAD_ANGLE_W - PIDX_W)");
  end

  if (DTHETA_MAX >= (1 << FOLD_W) || SA_MIN < 0 || ROOT_EXP_MAX < 1) begin : g_check_angle
    $error("nc_metric: root table word lengths do not fit the angle and weight formats");
  end

  if (MIN_GROUPS > 2) begin : g_check_span
    $error("nc_metric: the min tree takes at most eight candidate rings");
  end

  // copies of the tag bits and settings for each group of lanes
  logic [GROUPS-1:0] group_valid;
  logic [GROUPS-1:0] group_bank;
  nc_ring_set_t [GROUPS-1:0][1:0] ring_set;
  nc_cand_set_t [GROUPS-1:0] cand_set;
  nc_weight_set_t [GROUPS-1:0] weight_set;
  logic [GROUPS-1:0][SHIFT_W-1:0] root_shift;

  // lane values shared by the cells
  logic [LANES-1:0] lane_valid;
  logic [LANES-1:0][QUAD_ANGLE_W-1:0] theta;
  nc_fold_points_t [LANES-1:0][CANDS-1:0] point;
  logic [LANES-1:0][CANDS-1:0][ROOT_W-1:0] root;
  logic [LANES-1:0][CANDS-1:0][SA_W-1:0] sa;
  logic [LANES-1:0][CANDS-1:0][RAD_W-1:0] rad;

  // settings, tag and bank pipelines
  nc_metric_settings u_settings (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_bank      (i_bank),
      .i_tag       (i_tag),
      .o_valid     (group_valid),
      .o_bank      (group_bank),
      .o_ring_set  (ring_set),
      .o_cand_set  (cand_set),
      .o_weight_set(weight_set),
      .o_root_shift(root_shift),
      .o_tag       (o_tag)
  );

  // lanes and cells
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    localparam int GROUP = lane / GROUP_LANES;

    nc_metric_lane u_lane (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_valid     (group_valid[GROUP]),
        .i_bank      (group_bank[GROUP]),
        .i_mag       (i_mag[lane]),
        .i_theta     (i_angle[lane][QUAD_ANGLE_W-1:0]),
        .i_ring_set  (ring_set[GROUP]),
        .i_cand_set  (cand_set[GROUP]),
        .i_weight_set(weight_set[GROUP]),
        .i_root_shift(root_shift[GROUP]),
        .o_valid     (lane_valid[lane]),
        .o_theta     (theta[lane]),
        .o_point     (point[lane]),
        .o_root      (root[lane]),
        .o_sa        (sa[lane]),
        .o_rad       (rad[lane])
    );

    for (genvar phase = 0; phase < PHASES; phase++) begin : g_cell
      nc_metric_cell u_cell (
          .i_clk   (i_clk),
          .i_rst_n (i_rst_n),
          .i_phase (PIDX_W'(phase)),
          .i_valid (lane_valid[lane]),
          .i_theta (theta[lane]),
          .i_point (point[lane]),
          .i_root  (root[lane]),
          .i_sa    (sa[lane]),
          .i_rad   (rad[lane]),
          .o_metric(o_metric[lane][phase])
      );
    end
  end

  // fixed latency
  a_tag_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |-> ##LAT_METRIC o_tag == $past(
      i_tag, LAT_METRIC
  ))
  else $error("tag does not pass nc_metric in LAT_METRIC cycles");

  // known beats in, known metrics out
  a_input_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tag.valid |-> !$isunknown(
      {i_tag, i_mag, i_angle}
  ))
  else $error("valid beat with unknown tag, magnitude or angle");

  a_metric_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tag.valid |-> !$isunknown(o_metric))
  else $error("valid beat with unknown metrics");

endmodule
