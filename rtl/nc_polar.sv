module nc_polar
  import nc_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  nc_tag_t                          i_tag,
    input  logic    [LANES-1:0][  SYM_W-1:0] i_sym_i,
    input  logic    [LANES-1:0][  SYM_W-1:0] i_sym_q,
    output nc_tag_t                          o_tag,
    output logic    [LANES-1:0][  MAG_W-1:0] o_mag,
    output logic    [LANES-1:0][ANGLE_W-1:0] o_angle
);

  nc_tag_t tag_r[LAT_POLAR];

  // lanes
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    nc_cordic u_cordic (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_tag.valid),
        .i_sym_i(i_sym_i[lane]),
        .i_sym_q(i_sym_q[lane]),
        .o_mag  (o_mag[lane]),
        .o_angle(o_angle[lane])
    );
  end

  // tag pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < LAT_POLAR; stage++) begin
        tag_r[stage] <= TAG_IDLE;
      end
    end else begin
      tag_r[0] <= i_tag;
      for (int stage = 1; stage < LAT_POLAR; stage++) begin
        tag_r[stage] <= tag_r[stage-1];
      end
    end
  end

  assign o_tag = tag_r[LAT_POLAR-1];

  // fixed latency
  property p_tag_latency;
    @(posedge i_clk) disable iff (!i_rst_n) 1'b1 |-> ##LAT_POLAR o_tag == $past(
        i_tag, LAT_POLAR
    );
  endproperty
  a_tag_latency :
  assert property (p_tag_latency)
  else $error("tag does not pass nc_polar in LAT_POLAR cycles");

  // The clamp of nc_cordic is out of reach from the ports, because a 9-bit
  // symbol at a saturated corner comes out at 597.
  logic [LANES-1:0] mag_below_clamp;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_check_mag
    assign mag_below_clamp[lane] = o_mag[lane] != '1;
  end

  a_mag_below_clamp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tag.valid |-> &mag_below_clamp)
  else $error("magnitude clamp taken in lanes %b", $sampled(~mag_below_clamp));

endmodule
