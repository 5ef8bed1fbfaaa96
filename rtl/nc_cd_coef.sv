module nc_cd_coef
  import nc_cd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // tag of the frame in the cycle after its entry
    input logic i_tag_valid,
    input logic i_tag_bank,

    input cd_coef_set_t [1:0] i_banks,

    // bins of the same frame, CD_HOLD cycles after its entry
    input logic                    i_valid,
    input cd_cplx_t [CD_FFT_N-1:0] i_bins,

    output logic                    o_valid,
    output cd_cplx_t [CD_FFT_N-1:0] o_bins,
    output logic                    o_sat
);

  // select, products, sums
  localparam int STAGES = CD_COEF_LAT;

  // The bank bit reaches the select through a trunk, then one copy per
  // branch of bins and one per group, so every bin sees the same depth.
  localparam int GROUP_BINS = 8;
  localparam int BRANCH_GROUPS = 8;
  localparam int GROUPS = CD_FFT_N / GROUP_BINS;
  localparam int BRANCHES = (GROUPS + BRANCH_GROUPS - 1) / BRANCH_GROUPS;
  localparam int TRUNK = CD_HOLD - 3;

  if (GROUPS * GROUP_BINS != CD_FFT_N) begin : g_check_groups
    $error("nc_cd_coef: CD_FFT_N must be a multiple of GROUP_BINS");
  end

  if (TRUNK < 2 || STAGES != 3) begin : g_check_stages
    $error("nc_cd_coef: the bank copies and the three stages do not fit the latency");
  end

  logic [TRUNK-1:0] trunk_r;
  logic [BRANCHES-1:0] branch_r;
  logic [GROUPS-1:0] group_r;
  logic [STAGES-1:0] valid_r;
  logic [CD_FFT_N-1:0] sat;

  // bank of the frame, from the tag to the group copies
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trunk_r <= '0;
    end else begin
      trunk_r <= {trunk_r[TRUNK-2:0], i_tag_bank};
    end
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      branch_r <= '0;
      group_r  <= '0;
    end else begin
      branch_r <= {BRANCHES{trunk_r[TRUNK-1]}};
      for (int g = 0; g < GROUPS; g++) begin
        group_r[g] <= branch_r[g/BRANCH_GROUPS];
      end
    end
  end

  // frame valid through the select, products and sums
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  for (genvar k = 0; k < CD_FFT_N; k++) begin : g_bin
    cd_coef_t [1:0] coefs;

    assign coefs[0] = i_banks[0][k];
    assign coefs[1] = i_banks[1][k];

    nc_cd_coef_bin u_bin (
        .i_clk  (i_clk),
        .i_bank (group_r[k/GROUP_BINS]),
        .i_coefs(coefs),
        .i_bin  (i_bins[k]),
        .o_bin  (o_bins[k]),
        .o_sat  (sat[k])
    );
  end

  assign o_valid = valid_r[STAGES-1];
  assign o_sat   = o_valid && (|sat);

`ifndef SYNTHESIS
  // tag of the frame in the select stage, from a plain delay line
  logic [CD_HOLD-2:0] tag_valid_r;
  logic [CD_HOLD-2:0] tag_bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_valid_r <= '0;
      tag_bank_r  <= '0;
    end else begin
      tag_valid_r <= {tag_valid_r[CD_HOLD-3:0], i_tag_valid};
      tag_bank_r  <= {tag_bank_r[CD_HOLD-3:0], i_tag_bank};
    end
  end

  a_tag_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid == tag_valid_r[CD_HOLD-2])
  else $error("bins arrive out of step with the tag of their frame");

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_valid, i_tag_valid}))
  else $error("unknown valid at the coefficient multiply");

  a_tag_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tag_valid |-> !$isunknown(i_tag_bank))
  else $error("valid tag with an unknown bank");

  a_bins_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(i_bins))
  else $error("valid frame with unknown bins");

  a_bank_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(
      {group_r, i_banks}
  ))
  else $error("coefficient select of a valid frame with an unknown bank or coefficient");

  a_output_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown({o_bins, o_sat}))
  else $error("valid frame with unknown products");

  for (genvar g = 0; g < GROUPS; g++) begin : g_check_group
    a_group_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_valid |-> group_r[g] == tag_bank_r[CD_HOLD-2])
    else $error("group %0d: bank copy differs from the tag of its frame", g);
  end
`endif

endmodule
