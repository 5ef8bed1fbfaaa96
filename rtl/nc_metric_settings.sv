module nc_metric_settings
  import nc_pkg::*;
  import nc_ring_pkg::*;
  import nc_metric_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // the window, slicer and tracker fields of the banks are read by other units
    /* verilator lint_off UNUSEDSIGNAL */
    input nc_bank_t [1:0] i_bank,
    /* verilator lint_on UNUSEDSIGNAL */

    input nc_tag_t i_tag,

    // copies for each group of lanes: tag bits and both banks for stage 1, then the bank of the
    // beat for stages 2, 4 and 7
    output logic           [GROUPS-1:0]              o_valid,
    output logic           [GROUPS-1:0]              o_bank,
    output nc_ring_set_t   [GROUPS-1:0][        1:0] o_ring_set,
    output nc_cand_set_t   [GROUPS-1:0]              o_cand_set,
    output nc_weight_set_t [GROUPS-1:0]              o_weight_set,
    output logic           [GROUPS-1:0][SHIFT_W-1:0] o_root_shift,

    output nc_tag_t o_tag
);

  localparam int BANKS = 2;

  // settings tree, in registers after the bank register up to each reader
  localparam int TREE_DEPTH_MAX = LAT_IN + LAT_POLAR + LAT_FOT;
  localparam int BANK_COPY_DEPTH = 1;
  localparam int OFFSET_STEPS = 3;
  localparam int RING_SET_DEPTH = BANK_COPY_DEPTH + 1;
  localparam int CAND_SET_DEPTH = BANK_COPY_DEPTH + 2;
  localparam int WEIGHT_SET_DEPTH = BANK_COPY_DEPTH + OFFSET_STEPS + 2;
  localparam int ROOT_SHIFT_DEPTH = BANK_COPY_DEPTH + 2;

  // The tree has no reset. The first beat after reset reads the settings of stage s from copies
  // loaded TREE_DEPTH_MAX + s - 1 cycles after the banks, so no copy may lie deeper than that.
  if (RING_SET_DEPTH - STAGE_RING > TREE_DEPTH_MAX - 1 ||
      CAND_SET_DEPTH - STAGE_CAND > TREE_DEPTH_MAX - 1 ||
      WEIGHT_SET_DEPTH - STAGE_SEGMENT > TREE_DEPTH_MAX - 1 ||
      ROOT_SHIFT_DEPTH - STAGE_ROOT_INDEX > TREE_DEPTH_MAX - 1) begin : g_check_tree
    $error("nc_metric_settings: a setting reaches its stage later than the first beat after reset");
  end

  // settings of a bank as each stage reads them, each from a few fields of the bank
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic nc_ring_set_t ring_set(nc_bank_t bank);
    ring_set.thr = bank.thr;
    for (int i = 0; i < NUM_THR; i++) begin
      ring_set.thr_used[i] = i < ring_count(bank.fmt) - 1;
    end
  endfunction

  function automatic nc_cand_set_t cand_set(nc_bank_t bank);
    cand_set.fmt = bank.fmt;
    cand_set.ring_last = RING_W'(ring_count(bank.fmt) - 1);
    cand_set.radius = bank.radius;
  endfunction

  function automatic nc_weight_set_t weight_set(nc_bank_t bank);
    weight_set.shift = bank.metric_shift;
    weight_set.bp = bank.pwl_bp[PWL_SEGS-1:1];
    for (int s = 0; s < PWL_SEGS; s++) begin
      if (bank.metric == METRIC_PMAP) begin
        weight_set.slope[s] = bank.pwl_slope[s];
        weight_set.offset[s] = (OFFSET_W'(bank.pwl_icpt[s]) << SLOPE_FRAC) -
            OFFSET_W'($signed(bank.pwl_slope[s])) * OFFSET_W'($signed({1'b0, bank.pwl_bp[s]}));
      end else begin
        weight_set.slope[s]  = SLOPE_W'(EUCLID_SLOPE);
        weight_set.offset[s] = EUCLID_OFFSET;
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // bank copies
  nc_ring_set_t [BANKS-1:0] ring_bank_r;
  nc_cand_set_t [BANKS-1:0] cand_bank_r;
  logic [BANKS-1:0][SHIFT_W-1:0] shift_bank_r;
  logic [BANKS-1:0] pmap_bank_r;
  logic [BANKS-1:0][PWL_SEGS-1:0][PROD_W-1:0] bp_bank_r;
  logic [BANKS-1:0][PWL_SEGS-1:0][SLOPE_W-1:0] slope_bank_r;
  logic [BANKS-1:0][PWL_SEGS-1:0][WEIGHT_W-1:0] icpt_bank_r;

  // offsets, slope*bp in parts, summed, then taken from the intercept
  nc_pwl_parts_t [BANKS-1:0][PWL_SEGS-1:0] bp_parts_r;
  logic [BANKS-1:0][PWL_SEGS-1:0][BP_PRODUCT_W-1:0] bp_product_r;
  logic [BANKS-1:0][PWL_SEGS-1:0][OFFSET_W-1:0] offset_bank_r;
  nc_weight_set_t [BANKS-1:0] weight_bank;

  // group copies of both banks, and the copy that each stage reads
  nc_ring_set_t [BANKS-1:0] ring_group_r[GROUPS];
  nc_cand_set_t [BANKS-1:0] cand_group_r[GROUPS];
  nc_weight_set_t [BANKS-1:0] weight_group_r[GROUPS];
  logic [BANKS-1:0][SHIFT_W-1:0] shift_group_r[GROUPS];
  nc_cand_set_t cand_sel_r[GROUPS];
  nc_weight_set_t weight_sel_r[GROUPS];
  logic [SHIFT_W-1:0] shift_sel_r[GROUPS];

  // beat tags, and the valid and bank bits of each group
  nc_tag_t tag_r[STAGE_OUT:STAGE_RING];
  logic [GROUPS-1:0] valid_group_r;
  logic [GROUPS-1:0] bank_group_r[STAGE_ROOT_INDEX-2:STAGE_RING];

  // settings that each reading stage expects, for the checks
  nc_ring_set_t ring_set_want;
  nc_cand_set_t cand_set_want;
  nc_weight_set_t weight_set_want;
  logic [SHIFT_W-1:0] root_shift_want;

  // Equal copies must stay apart, so synthesis is told not to join them. Many of the used flags
  // of the thresholds are equal, and each drives its own copy in every group.
  (* keep *)
  always_ff @(posedge i_clk) begin
    for (int b = 0; b < BANKS; b++) begin
      ring_bank_r[b] <= ring_set(i_bank[b]);
      cand_bank_r[b] <= cand_set(i_bank[b]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < BANKS; b++) begin
      shift_bank_r[b] <= i_bank[b].metric_shift;
      pmap_bank_r[b] <= i_bank[b].metric == METRIC_PMAP;
      bp_bank_r[b] <= i_bank[b].pwl_bp;
      slope_bank_r[b] <= i_bank[b].pwl_slope;
      icpt_bank_r[b] <= i_bank[b].pwl_icpt;
    end
  end

  // offsets in OFFSET_STEPS registers
  always_ff @(posedge i_clk) begin
    for (int b = 0; b < BANKS; b++) begin
      for (int s = 0; s < PWL_SEGS; s++) begin
        bp_parts_r[b][s]   <= pwl_parts(slope_bank_r[b][s], bp_bank_r[b][s]);
        bp_product_r[b][s] <= BP_PRODUCT_W'(pwl_parts_sum(bp_parts_r[b][s]));
        if (pmap_bank_r[b]) begin
          offset_bank_r[b][s] <= (OFFSET_W'(icpt_bank_r[b][s]) << SLOPE_FRAC) -
              OFFSET_W'($signed(bp_product_r[b][s]));
        end else begin
          offset_bank_r[b][s] <= EUCLID_OFFSET;
        end
      end
    end
  end

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      weight_bank[b].shift = shift_bank_r[b];
      weight_bank[b].bp = bp_bank_r[b][PWL_SEGS-1:1];
      for (int s = 0; s < PWL_SEGS; s++) begin
        weight_bank[b].slope[s] = pmap_bank_r[b] ? slope_bank_r[b][s] : SLOPE_W'(EUCLID_SLOPE);
      end
      weight_bank[b].offset = offset_bank_r[b];
    end
  end

  // group copies, kept apart in synthesis
  // The copy for stage 2 is selected by the input tag, because no earlier copy of the bank bit
  // exists.
  (* keep *)
  always_ff @(posedge i_clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      ring_group_r[g] <= ring_bank_r;
      cand_group_r[g] <= cand_bank_r;
      weight_group_r[g] <= weight_bank;
      shift_group_r[g] <= shift_bank_r;

      cand_sel_r[g] <= cand_group_r[g][i_tag.bank];
      weight_sel_r[g] <= weight_group_r[g][bank_group_r[STAGE_SEGMENT-2][g]];
      shift_sel_r[g] <= shift_group_r[g][bank_group_r[STAGE_ROOT_INDEX-2][g]];
    end
  end

  // tag pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = STAGE_RING; stage <= STAGE_OUT; stage++) begin
        tag_r[stage] <= TAG_IDLE;
      end
    end else begin
      tag_r[STAGE_RING] <= i_tag;
      for (int stage = STAGE_RING + 1; stage <= STAGE_OUT; stage++) begin
        tag_r[stage] <= tag_r[stage-1];
      end
    end
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_group_r <= '0;
      for (int stage = STAGE_RING; stage <= STAGE_ROOT_INDEX - 2; stage++) begin
        bank_group_r[stage] <= '0;
      end
    end else begin
      valid_group_r <= {GROUPS{i_tag.valid}};
      bank_group_r[STAGE_RING] <= {GROUPS{i_tag.bank}};
      for (int stage = STAGE_RING + 1; stage <= STAGE_ROOT_INDEX - 2; stage++) begin
        bank_group_r[stage] <= bank_group_r[stage-1];
      end
    end
  end

  // tag out, and the copies that the lanes of each group read
  assign o_tag   = tag_r[STAGE_OUT];
  assign o_valid = valid_group_r;
  assign o_bank  = bank_group_r[STAGE_RING];

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      o_ring_set[g]   = ring_group_r[g];
      o_cand_set[g]   = cand_sel_r[g];
      o_weight_set[g] = weight_sel_r[g];
      o_root_shift[g] = shift_sel_r[g];
    end
  end

  // each group copy of the tag follows the tag, and each reading stage sees its beat's bank
  assign ring_set_want   = ring_set(i_bank[i_tag.bank]);
  assign cand_set_want   = cand_set(i_bank[tag_r[STAGE_CAND-1].bank]);
  assign weight_set_want = weight_set(i_bank[tag_r[STAGE_SEGMENT-1].bank]);
  assign root_shift_want = i_bank[tag_r[STAGE_ROOT_INDEX-1].bank].metric_shift;

  for (genvar g = 0; g < GROUPS; g++) begin : g_check_group
    for (genvar stage = STAGE_RING; stage <= STAGE_ROOT_INDEX - 2; stage++) begin : g_stage
      a_group_bank :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          bank_group_r[stage][g] == tag_r[stage].bank)
      else $error("group %0d: bank bit of stage %0d differs from the tag", g, stage);
    end

    a_group_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_group_r[g] == tag_r[STAGE_RING].valid)
    else $error("group %0d: valid bit differs from the tag", g);

    a_ring_set_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_tag.valid |-> ring_group_r[g][i_tag.bank] == ring_set_want)
    else $error("group %0d: stage 1 thresholds differ from the bank of the beat", g);

    a_cand_set_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        tag_r[STAGE_CAND-1].valid |-> cand_sel_r[g] == cand_set_want)
    else $error("group %0d: stage 2 radii differ from the bank of the beat", g);

    a_weight_set_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        tag_r[STAGE_SEGMENT-1].valid |-> weight_sel_r[g] == weight_set_want)
    else $error("group %0d: stage 4 weight settings differ from the bank of the beat", g);

    a_root_shift_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        tag_r[STAGE_ROOT_INDEX-1].valid |-> shift_sel_r[g] == root_shift_want)
    else $error("group %0d: stage 7 metric shift differs from the bank of the beat", g);
  end

endmodule
