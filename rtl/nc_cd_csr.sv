module nc_cd_csr
  import nc_cd_pkg::*;
  import nc_cd_csr_pkg::*;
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

    // entry beats and saturation events
    input logic                              i_valid,
    input logic [CD_POLS-1:0][CD_PLACES-1:0] i_events,

    // banks and the tag of beats entering now
    output cd_tag_t            o_tag,
    output cd_coef_set_t [1:0] o_banks,
    output logic               o_holding
);

  localparam int BANKS = 2;
  localparam int HOLD_W = $clog2(CD_HOLD);

  // apb transfer
  logic                                          ready_r;
  cd_reg_sel_t                                   sel;
  cd_reg_sel_t                                   sel_r;
  logic         [      DATA_W-1:0]               read_data;
  logic         [      DATA_W-1:0]               rdata_r;
  logic                                          access;
  logic                                          write_access;
  logic                                          write_error;

  // staging copy, banks and commits
  cd_coef_set_t                                  staging_r;
  cd_coef_set_t                                  staging_nxt;
  cd_coef_set_t [       BANKS-1:0]               bank_r;
  logic         [       BANKS-1:0]               bank_load;
  logic                                          active_r;
  logic         [  CD_EPOCH_W-1:0]               epoch_r;
  logic         [      HOLD_W-1:0]               hold_r;
  logic         [      HOLD_W-1:0]               hold_nxt;
  logic                                          holding;
  logic                                          commit_req;
  logic                                          commit_accept;
  logic                                          commit_refused;

  // counters and sticky flags
  logic                                          counter_clear;
  logic         [SAT_COUNTERS-1:0]               events;
  logic                                          refused_r;
  logic                                          refused_nxt;
  logic         [SAT_COUNTERS-1:0]               sat_flag_r;
  logic         [SAT_COUNTERS-1:0]               sat_flag_nxt;
  logic         [SAT_COUNTERS-1:0]               flag_write_clear;
  logic         [    CD_CNT_W-1:0]               beat_count_r;
  logic         [    CD_CNT_W-1:0]               beat_count_nxt;
  logic         [    CD_CNT_W-1:0]               commit_count_r;
  logic         [    CD_CNT_W-1:0]               commit_count_nxt;
  logic         [    CD_CNT_W-1:0]               refuse_count_r;
  logic         [    CD_CNT_W-1:0]               refuse_count_nxt;
  logic         [SAT_COUNTERS-1:0][CD_CNT_W-1:0] sat_count_r;
  logic         [SAT_COUNTERS-1:0][CD_CNT_W-1:0] sat_count_nxt;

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

  // decode and read mux run in the setup cycle, straight from the address port, so a
  // read returns the register as it stood then
  assign sel = reg_decode(i_paddr);

  always_ff @(posedge i_clk) begin
    sel_r   <= sel;
    rdata_r <= i_psel ? read_data : '0;
  end

  assign write_error = sel_r.id == REG_NONE || (i_pwrite && reg_read_only(sel_r.id));

  assign commit_req = write_access && sel_r.id == REG_COMMIT && i_pstrb[0] && i_pwdata[COMMIT_GO];
  assign commit_refused = commit_req && holding;
  assign commit_accept = commit_req && !holding;

  assign o_pready = ready_r;
  assign o_prdata = rdata_r;
  assign o_pslverr = access && (write_error || commit_refused);

  // read mux
  always_comb begin
    read_data = '0;
    case (sel.id)
      REG_ID: read_data = ID_VALUE;
      REG_VERSION: read_data = VERSION_VALUE;
      REG_STATUS: begin
        read_data[STATUS_ACTIVE_BANK] = active_r;
        read_data[STATUS_HOLDING] = holding;
        read_data[STATUS_EPOCH+:CD_EPOCH_W] = epoch_r;
      end
      REG_ERRORS: begin
        read_data[ERRORS_REFUSED] = refused_r;
        read_data[ERRORS_SAT+:SAT_COUNTERS] = sat_flag_r;
      end
      REG_BEAT_COUNT: read_data = beat_count_r;
      REG_COMMIT_COUNT: read_data = commit_count_r;
      REG_REFUSE_COUNT: read_data = refuse_count_r;
      REG_SAT_COUNT: read_data = sat_count_r[sel.index[SAT_INDEX_W-1:0]];
      REG_COEF: read_data = coef_word(staging_r[sel.index]);
      default: read_data = '0;
    endcase
  end

  // staging writes
  always_comb begin
    staging_nxt = staging_r;
    if (write_access && sel_r.id == REG_COEF) begin
      for (int k = 0; k < CD_FFT_N; k++) begin
        if (sel_r.index == COEF_INDEX_W'(k)) begin
          staging_nxt[k] = coef_write(staging_r[k], i_pwdata, i_pstrb);
        end
      end
    end
  end

  // commits
  assign holding = hold_r != '0;

  always_comb begin
    hold_nxt = hold_r;
    if (commit_accept) begin
      hold_nxt = HOLD_W'(CD_HOLD - 1);
    end else if (holding) begin
      hold_nxt = hold_r - HOLD_W'(1);
    end
  end

  // an accepted commit loads the idle bank, which becomes active at once
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_load[b] = commit_accept && active_r != 1'(b);
    end
  end

  // counters and sticky flags
  assign counter_clear = write_access && sel_r.id == REG_CTRL && i_pstrb[0] && i_pwdata[CTRL_CLEAR];
  assign events = i_events;
  always_comb begin
    for (int i = 0; i < SAT_COUNTERS; i++) begin
      flag_write_clear[i] = write_access && sel_r.id == REG_ERRORS
          && i_pstrb[(ERRORS_SAT+i)/8] && i_pwdata[ERRORS_SAT+i];
    end
  end

  always_comb begin
    refused_nxt = refused_r;
    if (write_access && sel_r.id == REG_ERRORS && i_pstrb[ERRORS_REFUSED/8]
        && i_pwdata[ERRORS_REFUSED]) begin
      refused_nxt = 1'b0;
    end
    if (commit_refused) begin
      refused_nxt = 1'b1;
    end

    // an event wins over a write of 1 to its flag
    sat_flag_nxt = (sat_flag_r & ~flag_write_clear) | events;

    beat_count_nxt = beat_count_r + CD_CNT_W'(i_valid);
    commit_count_nxt = commit_count_r + CD_CNT_W'(commit_accept);
    refuse_count_nxt = refuse_count_r + CD_CNT_W'(commit_refused);
    for (int i = 0; i < SAT_COUNTERS; i++) begin
      sat_count_nxt[i] = sat_count_r[i] + CD_CNT_W'(events[i]);
    end

    // a clear wins over every increment and flag set of its cycle
    if (counter_clear) begin
      refused_nxt = 1'b0;
      sat_flag_nxt = '0;
      beat_count_nxt = '0;
      commit_count_nxt = '0;
      refuse_count_nxt = '0;
      sat_count_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      staging_r <= coef_reset();
      bank_r <= {BANKS{coef_reset()}};
      active_r <= 1'b0;
      epoch_r <= '0;
      hold_r <= '0;
      refused_r <= 1'b0;
      sat_flag_r <= '0;
      beat_count_r <= '0;
      commit_count_r <= '0;
      refuse_count_r <= '0;
      sat_count_r <= '0;
    end else begin
      staging_r <= staging_nxt;
      for (int b = 0; b < BANKS; b++) begin
        if (bank_load[b]) begin
          bank_r[b] <= staging_r;
        end
      end
      if (commit_accept) begin
        active_r <= !active_r;
        epoch_r  <= epoch_r + CD_EPOCH_W'(1);
      end
      hold_r <= hold_nxt;
      refused_r <= refused_nxt;
      sat_flag_r <= sat_flag_nxt;
      beat_count_r <= beat_count_nxt;
      commit_count_r <= commit_count_nxt;
      refuse_count_r <= refuse_count_nxt;
      sat_count_r <= sat_count_nxt;
    end
  end

  assign o_tag.bank = active_r;
  assign o_tag.epoch = epoch_r;
  assign o_banks = bank_r;
  assign o_holding = holding;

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

  // commits and the hold
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit_req && holding |-> o_pslverr)
  else $error("commit accepted while the old bank is in use");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      commit_accept |=> hold_r == HOLD_W'(CD_HOLD - 1) && active_r != $past(
      active_r
  ) && epoch_r == $past(
      epoch_r
  ) + CD_EPOCH_W'(1))
  else $error("accepted commit did not switch banks and advance the epoch");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !commit_accept |=> $stable(
      bank_r
  ) && $stable(
      active_r
  ) && $stable(
      epoch_r
  ))
  else $error("bank or epoch changed without a commit");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !bank_load[active_r])
  else $error("active bank loaded");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_r <= HOLD_W'(CD_HOLD - 1))
  else $error("hold counter out of range");
`endif

`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (!o_pslverr || access);
      assert (!commit_accept || !holding);
      assert (!bank_load[active_r]);
      assert (hold_r <= HOLD_W'(CD_HOLD - 1));
    end
  end
`endif

endmodule
