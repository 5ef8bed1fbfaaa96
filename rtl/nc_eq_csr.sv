module nc_eq_csr
  import nc_eq_pkg::*;
  import nc_eq_csr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // apb4 slave
    input  logic              i_psel,
    input  logic              i_penable,
    input  logic              i_pwrite,
    input  logic [ADDR_W-1:0] i_paddr,
    input  logic [DATA_W-1:0] i_pwdata,
    input  logic [STRB_W-1:0] i_pstrb,
    input  logic [       2:0] i_pprot,
    output logic              o_pready,
    output logic [DATA_W-1:0] o_prdata,
    output logic              o_pslverr,

    // banks
    input  logic           i_valid,
    output logic           o_bank,
    output eq_bank_t [1:0] o_banks,

    // tap commands, staging and snapshot
    output logic     o_cmd_valid,
    output eq_cmd_e  o_cmd,
    output acc_set_t o_staged,
    input  acc_set_t i_snapshot,

    // frequency estimates and error power
    output logic [EQ_POLS-1:0]             o_freq_wr,
    output logic [ FREQ_W-1:0]             o_freq_wr_data,
    input  logic [EQ_POLS-1:0][FREQ_W-1:0] i_freq,
    output logic                           o_epm_clear,
    input  logic [EQ_POLS-1:0][ EPM_W-1:0] i_epm,

    // datapath status
    input logic                i_out_valid,
    input logic [EQ_LANES-1:0] i_x_sat,
    input logic [EQ_LANES-1:0] i_y_sat,
    input logic                i_acc_sat,
    input logic                i_los_valid,
    input logic                i_los_x,
    input logic                i_los_y
);

  localparam int POL_X = 0;
  localparam int POL_Y = 1;
  localparam int BANKS = 2;
  localparam int HOLD_W = $clog2(EQ_COMMIT_HOLD);
  localparam int GROUP_COUNT_W = $clog2(EQ_GROUP_LANES + 1);
  localparam int SAT_SUM_W = $clog2(EQ_LANES + 1);

  // apb transfer
  logic                                                              ready_r;
  eq_reg_sel_t                                                       sel;
  eq_reg_sel_t                                                       sel_r;
  logic        [       DATA_W-1:0]                                   read_data;
  logic        [       DATA_W-1:0]                                   rdata_r;
  logic                                                              access;
  logic                                                              write_access;
  logic                                                              write_error;
  logic                                                              mode_reserved;
  logic                                                              cmd_reserved;
  logic        [        ACC_W-1:0]                                   strobe_mask;

  // settings and commits
  eq_bank_t                                                          staging_r;
  eq_bank_t                                                          staging_nxt;
  eq_bank_t    [        BANKS-1:0]                                   bank_r;
  logic                                                              active_r;
  logic        [       HOLD_W-1:0]                                   hold_r;
  logic        [       HOLD_W-1:0]                                   hold_nxt;
  logic                                                              holding;
  logic                                                              commit_req;
  logic                                                              commit_accept;
  logic                                                              commit_refused;

  // tap staging, snapshot and commands
  logic        [    TAP_WORDS-1:0][    ACC_W-1:0]                    stage_r;
  logic        [    TAP_WORDS-1:0][    ACC_W-1:0]                    stage_nxt;
  logic        [TAP_WORDS_PAD-1:0][    ACC_W-1:0]                    stage_words;
  logic        [TAP_WORDS_PAD-1:0][    ACC_W-1:0]                    snap_words;
  logic                                                              cmd_write;
  logic                                                              cmd_valid_r;
  eq_cmd_e                                                           cmd_r;

  // frequency writes
  logic                                                              freq_write;
  logic                                                              freq_pol;
  logic        [       FREQ_W-1:0]                                   freq_merged;
  logic        [      EQ_POLS-1:0]                                   freq_wr_r;
  logic        [       FREQ_W-1:0]                                   freq_data_r;

  // counters, flags and status
  logic                                                              counter_clear;
  logic        [     ERRORS_W-1:0]                                   errors_r;
  logic        [     ERRORS_W-1:0]                                   errors_nxt;
  logic        [       DATA_W-1:0]                                   beat_count_r;
  logic        [       DATA_W-1:0]                                   beat_count_nxt;
  logic        [      EQ_POLS-1:0][   DATA_W-1:0]                    sat_count_r;
  logic        [      EQ_POLS-1:0][   DATA_W-1:0]                    sat_count_nxt;
  logic        [       DATA_W-1:0]                                   acc_sat_count_r;
  logic        [       DATA_W-1:0]                                   acc_sat_count_nxt;
  logic        [       DATA_W-1:0]                                   commit_count_r;
  logic        [       DATA_W-1:0]                                   commit_count_nxt;
  logic        [       DATA_W-1:0]                                   refuse_count_r;
  logic        [       DATA_W-1:0]                                   refuse_count_nxt;
  logic        [      EQ_POLS-1:0][ EQ_LANES-1:0]                    out_sat;
  logic        [      EQ_POLS-1:0][EQ_GROUPS-1:0][GROUP_COUNT_W-1:0] group_count_r;
  logic        [      EQ_POLS-1:0][EQ_GROUPS-1:0][GROUP_COUNT_W-1:0] group_count_nxt;
  logic        [      EQ_POLS-1:0][SAT_SUM_W-1:0]                    sat_sum_r;
  logic        [      EQ_POLS-1:0][SAT_SUM_W-1:0]                    sat_sum_nxt;
  logic        [    SAT_SUM_W-1:0]                                   group_wide;
  logic                                                              out_sat_seen;
  logic                                                              los_valid_r;
  logic                                                              los_x_r;
  logic                                                              los_y_r;
  logic                                                              los_x_status_r;
  logic                                                              los_y_status_r;

  // transfer phases
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else begin
      ready_r <= 1'b1;
    end
  end

  assign access = i_psel && i_penable && ready_r;
  assign write_access = access && i_pwrite && !write_error;

  // the decode and the read data are taken in the setup cycle, so a read returns the
  // register as it stood then and the read mux stays off the access path
  assign sel = reg_decode(i_paddr);

  always_ff @(posedge i_clk) begin
    sel_r   <= sel;
    rdata_r <= i_psel ? read_data : '0;
  end

  // errors of the access cycle
  assign mode_reserved = sel_r.id == REG_MODE && i_pstrb[0]
      && i_pwdata[MODE_MODE+:2] == MODE_RESERVED;
  assign cmd_reserved = sel_r.id == REG_TAP_CMD && i_pstrb[0]
      && i_pwdata[TAP_CMD_CMD+:TAP_CMD_W] > TAP_CMD_W'(CMD_ORTHO);
  assign write_error = sel_r.id == REG_NONE || (i_pwrite && (reg_read_only(
      sel_r.id
  ) || mode_reserved || cmd_reserved));

  assign commit_req = write_access && sel_r.id == REG_COMMIT && i_pstrb[0] && i_pwdata[COMMIT_GO];
  assign commit_refused = commit_req && holding;
  assign commit_accept = commit_req && !holding;

  assign o_pready = ready_r;
  assign o_prdata = rdata_r;
  assign o_pslverr = access && (write_error || commit_refused);

  // tap arrays in register order
  always_comb begin
    stage_words = '0;
    snap_words  = '0;
    for (int f = 0; f < EQ_FILTERS; f++) begin
      for (int n = 0; n < EQ_TAPS; n++) begin
        stage_words[2*(EQ_TAPS*f+n)] = stage_r[2*(EQ_TAPS*f+n)];
        stage_words[2*(EQ_TAPS*f+n)+1] = stage_r[2*(EQ_TAPS*f+n)+1];
        snap_words[2*(EQ_TAPS*f+n)] = i_snapshot[f][n].re;
        snap_words[2*(EQ_TAPS*f+n)+1] = i_snapshot[f][n].im;
        o_staged[f][n].re = stage_r[2*(EQ_TAPS*f+n)];
        o_staged[f][n].im = stage_r[2*(EQ_TAPS*f+n)+1];
      end
    end
  end

  // read mux
  always_comb begin
    read_data = '0;
    case (sel.id)
      REG_ID: read_data = ID_VALUE;
      REG_VERSION: read_data = VERSION_VALUE;
      REG_STATUS: begin
        read_data[STATUS_ACTIVE_BANK] = active_r;
        read_data[STATUS_HOLDING] = holding;
        read_data[STATUS_LOS_X] = los_x_status_r;
        read_data[STATUS_LOS_Y] = los_y_status_r;
      end
      REG_ERRORS: read_data[ERRORS_W-1:0] = errors_r;
      REG_BEAT_COUNT: read_data = beat_count_r;
      REG_SAT_COUNT_X: read_data = sat_count_r[POL_X];
      REG_SAT_COUNT_Y: read_data = sat_count_r[POL_Y];
      REG_ACC_SAT_COUNT: read_data = acc_sat_count_r;
      REG_COMMIT_COUNT: read_data = commit_count_r;
      REG_REFUSE_COUNT: read_data = refuse_count_r;
      REG_EPM_X: read_data = DATA_W'(i_epm[POL_X]);
      REG_EPM_Y: read_data = DATA_W'(i_epm[POL_Y]);
      REG_FREQ_X: read_data = DATA_W'(signed'(i_freq[POL_X]));
      REG_FREQ_Y: read_data = DATA_W'(signed'(i_freq[POL_Y]));
      REG_MODE, REG_GRID, REG_R2, REG_MU, REG_ERRSH, REG_FREQ_CTRL, REG_LOS_THR: begin
        read_data = staging_word(sel.id, staging_r);
      end
      REG_TAP_STAGE: read_data = DATA_W'(stage_words[sel.index]);
      REG_TAP_SNAP: read_data = DATA_W'(signed'(snap_words[sel.index]));
      default: read_data = '0;
    endcase
  end

  // staging writes
  assign strobe_mask = ACC_W'(byte_mask(i_pstrb));

  always_comb begin
    staging_nxt = staging_r;
    if (write_access) begin
      staging_nxt = staging_write(sel_r.id, staging_r, i_pwdata, i_pstrb);
    end
  end

  always_comb begin
    stage_nxt = stage_r;
    if (write_access && sel_r.id == REG_TAP_STAGE) begin
      for (int i = 0; i < TAP_WORDS; i++) begin
        if (sel_r.index == INDEX_W'(i)) begin
          stage_nxt[i] = (stage_r[i] & ~strobe_mask) | (i_pwdata[ACC_W-1:0] & strobe_mask);
        end
      end
    end
  end

  // commits
  assign holding = hold_r != '0;

  always_comb begin
    hold_nxt = hold_r;
    if (commit_accept) begin
      hold_nxt = HOLD_W'(EQ_COMMIT_HOLD - 1);
    end else if (holding) begin
      hold_nxt = hold_r - HOLD_W'(1);
    end
  end

  // tap commands and frequency writes act in the cycle after the access
  assign cmd_write = write_access && sel_r.id == REG_TAP_CMD && i_pstrb[0]
      && i_pwdata[TAP_CMD_CMD+:TAP_CMD_W] != '0;

  assign freq_write = write_access && (sel_r.id == REG_FREQ_X || sel_r.id == REG_FREQ_Y)
      && i_pstrb[1:0] != '0;
  assign freq_pol = sel_r.id == REG_FREQ_Y;
  assign freq_merged = (i_freq[freq_pol] & ~strobe_mask[FREQ_W-1:0])
      | (i_pwdata[FREQ_W-1:0] & strobe_mask[FREQ_W-1:0]);

  // saturation counts
  assign out_sat[POL_X] = i_x_sat;
  assign out_sat[POL_Y] = i_y_sat;

  always_comb begin
    for (int p = 0; p < EQ_POLS; p++) begin
      for (int g = 0; g < EQ_GROUPS; g++) begin
        group_count_nxt[p][g] = '0;
        for (int j = 0; j < EQ_GROUP_LANES; j++) begin
          group_count_nxt[p][g] = group_count_nxt[p][g]
              + GROUP_COUNT_W'(i_out_valid && out_sat[p][EQ_GROUP_LANES*g+j]);
        end
      end

      sat_sum_nxt[p] = '0;
      for (int g = 0; g < EQ_GROUPS; g++) begin
        group_wide = '0;
        group_wide[GROUP_COUNT_W-1:0] = group_count_r[p][g];
        sat_sum_nxt[p] = sat_sum_nxt[p] + group_wide;
      end
    end
  end

  assign out_sat_seen = sat_sum_r != '0;

  // counters and sticky flags
  assign counter_clear = write_access && sel_r.id == REG_CTRL && i_pstrb[0] && i_pwdata[CTRL_CLEAR];

  always_comb begin
    errors_nxt = errors_r;
    if (write_access && sel_r.id == REG_ERRORS && i_pstrb[0]) begin
      errors_nxt = errors_r & ~i_pwdata[ERRORS_W-1:0];
    end
    if (commit_refused) begin
      errors_nxt[ERRORS_REFUSED] = 1'b1;
    end
    if (i_acc_sat) begin
      errors_nxt[ERRORS_ACC_SAT] = 1'b1;
    end
    if (out_sat_seen) begin
      errors_nxt[ERRORS_OUT_SAT] = 1'b1;
    end

    beat_count_nxt = beat_count_r + DATA_W'(i_valid);
    for (int p = 0; p < EQ_POLS; p++) begin
      sat_count_nxt[p] = sat_count_r[p] + DATA_W'(sat_sum_r[p]);
    end
    acc_sat_count_nxt = acc_sat_count_r + DATA_W'(i_acc_sat);
    commit_count_nxt  = commit_count_r + DATA_W'(commit_accept);
    refuse_count_nxt  = refuse_count_r + DATA_W'(commit_refused);

    // a clear wins over an increment in the same cycle
    if (counter_clear) begin
      beat_count_nxt = '0;
      sat_count_nxt = '0;
      acc_sat_count_nxt = '0;
      commit_count_nxt = '0;
      refuse_count_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      staging_r <= bank_default();
      bank_r <= {BANKS{bank_default()}};
      active_r <= 1'b0;
      hold_r <= '0;
      stage_r <= '0;
      cmd_valid_r <= 1'b0;
      cmd_r <= CMD_NONE;
      freq_wr_r <= '0;
      freq_data_r <= '0;
      errors_r <= '0;
      beat_count_r <= '0;
      sat_count_r <= '0;
      acc_sat_count_r <= '0;
      commit_count_r <= '0;
      refuse_count_r <= '0;
      group_count_r <= '0;
      sat_sum_r <= '0;
      los_valid_r <= 1'b0;
      los_x_r <= 1'b0;
      los_y_r <= 1'b0;
      los_x_status_r <= 1'b0;
      los_y_status_r <= 1'b0;
    end else begin
      staging_r <= staging_nxt;
      if (commit_accept) begin
        bank_r[!active_r] <= staging_r;
        active_r <= !active_r;
      end
      hold_r <= hold_nxt;
      stage_r <= stage_nxt;
      cmd_valid_r <= cmd_write;
      if (cmd_write) begin
        cmd_r <= eq_cmd_e'(i_pwdata[TAP_CMD_CMD+:TAP_CMD_W]);
      end
      for (int p = 0; p < EQ_POLS; p++) begin
        freq_wr_r[p] <= freq_write && freq_pol == 1'(p);
      end
      if (freq_write) begin
        freq_data_r <= freq_merged;
      end
      errors_r <= errors_nxt;
      beat_count_r <= beat_count_nxt;
      sat_count_r <= sat_count_nxt;
      acc_sat_count_r <= acc_sat_count_nxt;
      commit_count_r <= commit_count_nxt;
      refuse_count_r <= refuse_count_nxt;
      group_count_r <= group_count_nxt;
      sat_sum_r <= sat_sum_nxt;

      // the status bits change at the end of the cycle in which the beat's update lands
      los_valid_r <= i_los_valid;
      if (i_los_valid) begin
        los_x_r <= i_los_x;
        los_y_r <= i_los_y;
      end
      if (los_valid_r) begin
        los_x_status_r <= los_x_r;
        los_y_status_r <= los_y_r;
      end
    end
  end

  assign o_bank = active_r;
  assign o_banks = bank_r;
  assign o_cmd_valid = cmd_valid_r;
  assign o_cmd = cmd_r;
  assign o_freq_wr = freq_wr_r;
  assign o_freq_wr_data = freq_data_r;
  assign o_epm_clear = counter_clear;

`ifndef SYNTHESIS
  // apb4 protocol
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_penable |-> i_psel)
  else $error("penable without psel");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_psel && !i_penable |=> i_psel && i_penable && $stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ) && $stable(
      i_pwdata
  ) && $stable(
      i_pstrb
  ))
  else $error("apb setup not followed by a matching access");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> access)
  else $error("pslverr outside an access");

  // refusals
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit_req && holding |-> o_pslverr)
  else $error("commit accepted while the old bank is in use");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      commit_accept |=> hold_r == HOLD_W'(EQ_COMMIT_HOLD - 1) && active_r != $past(
      active_r
  ))
  else $error("accepted commit did not switch banks");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !commit_accept |=> $stable(
      bank_r
  ) && $stable(
      active_r
  ))
  else $error("bank changed without a commit");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      staging_r.mode != MODE_RESERVED && bank_r[0].mode != MODE_RESERVED
      && bank_r[1].mode != MODE_RESERVED)
  else $error("reserved mode in the settings");

  // one command or frequency write at a time
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cmd_valid |=> !o_cmd_valid)
  else $error("tap commands in consecutive cycles");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cmd_valid |-> o_cmd inside {CMD_LOAD, CMD_CAPTURE, CMD_CENTRE, CMD_ORTHO})
  else $error("tap command with a reserved code");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_freq_wr))
  else $error("frequency write to both polarizations");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_freq_wr != '0 |=> o_freq_wr == '0)
  else $error("frequency writes in consecutive cycles");
`endif

`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (!o_pslverr || access);
      assert (!commit_accept || !holding);
      assert (hold_r <= HOLD_W'(EQ_COMMIT_HOLD - 1));
      assert (!(cmd_write && cmd_valid_r));
    end
  end
`endif

endmodule
