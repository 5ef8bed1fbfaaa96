module nc_cd_csr_formal
  import nc_cd_pkg::*;
  import nc_cd_csr_pkg::*;
(
    input logic                               i_clk,
    input logic                               i_rst_n,
    input logic                               i_psel,
    input logic                               i_penable,
    input logic                               i_pwrite,
    input logic         [         ADDR_W-1:0] i_paddr,
    input logic         [         DATA_W-1:0] i_pwdata,
    input logic         [         STRB_W-1:0] i_pstrb,
    input logic                               i_pready,
    input logic         [         DATA_W-1:0] i_prdata,
    input logic                               i_pslverr,
    input logic                               i_valid,
    input cd_tag_t                            i_tag,
    input cd_coef_set_t [                1:0] i_banks,
    input logic                               i_holding,
    input cd_coef_set_t                       i_staging,
    input logic         [                1:0] i_bank_load,
    input logic         [       CD_CNT_W-1:0] i_commit_count,
    input logic         [       CD_CNT_W-1:0] i_refuse_count,
    input logic         [$clog2(CD_HOLD)-1:0] i_hold
);

  localparam int HOLD = CD_HOLD;
  localparam int AGE_W = $clog2(HOLD + 1);

  // transfers seen at the port
  logic                  access;
  logic                  write;
  logic                  request;
  logic                  accepted;
  logic                  refused;
  logic                  clear;
  logic                  commit_read;
  logic                  refuse_read;

  // the harness's own view of commits: age of the last accepted one, the
  // active bank and epoch it implies, and the counts
  logic [     AGE_W-1:0] age_r;
  logic                  recent;
  logic                  active_r;
  logic [CD_EPOCH_W-1:0] epoch_r;
  logic [  CD_CNT_W-1:0] commits_r;
  logic [  CD_CNT_W-1:0] refusals_r;

  // beats of the last HOLD entry cycles, element k entered k + 1 cycles ago
  logic [      HOLD-1:0] entry_valid_r;
  logic [      HOLD-1:0] entry_bank_r;
  logic                  entering;

  assign access = i_psel && i_penable && i_pready;
  assign write = access && i_pwrite && i_pstrb[0];
  assign request = write && i_paddr == ADDR_COMMIT && i_pwdata[COMMIT_GO];
  assign accepted = request && !i_pslverr;
  assign refused = request && i_pslverr;
  assign clear = write && i_paddr == ADDR_CTRL && i_pwdata[CTRL_CLEAR];
  assign commit_read = access && !i_pwrite && i_paddr == ADDR_COMMIT_COUNT;
  assign refuse_read = access && !i_pwrite && i_paddr == ADDR_REFUSE_COUNT;
  assign recent = age_r < AGE_W'(HOLD);
  assign entering = i_rst_n && i_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_r <= AGE_W'(HOLD);
      active_r <= 1'b0;
      epoch_r <= '0;
      commits_r <= '0;
      refusals_r <= '0;
      entry_valid_r <= '0;
      entry_bank_r <= '0;
    end else begin
      if (accepted) begin
        age_r <= AGE_W'(1);
        active_r <= !active_r;
        epoch_r <= epoch_r + CD_EPOCH_W'(1);
      end else if (recent) begin
        age_r <= age_r + 1'b1;
      end

      if (clear) begin
        commits_r  <= '0;
        refusals_r <= '0;
      end else begin
        commits_r  <= commits_r + CD_CNT_W'(accepted);
        refusals_r <= refusals_r + CD_CNT_W'(refused);
      end

      entry_valid_r <= {entry_valid_r[HOLD-2:0], i_valid};
      entry_bank_r  <= {entry_bank_r[HOLD-2:0], i_tag.bank};
    end
  end

  // a bank that a beat in flight still has to read, entered in the last
  // HOLD - 1 cycles or entering now
  logic [1:0] bank_needed;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      bank_needed[b] = entering && i_tag.bank == 1'(b);
      for (int k = 0; k < HOLD - 1; k++) begin
        if (entry_valid_r[k] && entry_bank_r[k] == 1'(b)) begin
          bank_needed[b] = 1'b1;
        end
      end
    end
  end

  // a bank that a beat entered in the last HOLD cycles read after the previous
  // edge, so a load at that edge would have reached the beat
  logic [1:0] bank_in_flight;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      bank_in_flight[b] = 1'b0;
      for (int k = 0; k < HOLD; k++) begin
        if (entry_valid_r[k] && entry_bank_r[k] == 1'(b)) begin
          bank_in_flight[b] = 1'b1;
        end
      end
    end
  end

  // a beat of the idle bank entered no earlier than the last accepted commit
  logic [HOLD-1:0] entry_age_ok;

  always_comb begin
    for (int k = 0; k < HOLD; k++) begin
      entry_age_ok[k] = !entry_valid_r[k] || entry_bank_r[k] == active_r || int'(age_r) <= k + 1;
    end
  end

  // values of the previous cycle
  logic                        past_live_r;
  logic                        past_accepted_r;
  logic                        past_refused_r;
  logic                        past_recent_r;
  cd_tag_t                     past_tag_r;
  cd_coef_set_t [         1:0] past_banks_r;
  cd_coef_set_t                past_staging_r;
  logic         [CD_CNT_W-1:0] past_commits_r;
  logic         [CD_CNT_W-1:0] past_refusals_r;

  always_ff @(posedge i_clk) begin
    past_live_r     <= i_rst_n;
    past_accepted_r <= accepted;
    past_refused_r  <= refused;
    past_recent_r   <= recent;
    past_tag_r      <= i_tag;
    past_banks_r    <= i_banks;
    past_staging_r  <= i_staging;
    past_commits_r  <= commits_r;
    past_refusals_r <= refusals_r;
  end

`ifdef FORMAL
  logic              init_r = 1'b1;
  logic              apb_access_r;
  logic [ADDR_W-1:0] apb_addr_r;
  logic              apb_write_r;
  logic [DATA_W-1:0] apb_wdata_r;
  logic [STRB_W-1:0] apb_strb_r;

  // reset in the first cycle
  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  // apb4 requester: setup, then access with the same transfer until ready
  always_ff @(posedge i_clk) begin
    apb_access_r <= i_psel && !(i_penable && i_pready);
    apb_addr_r   <= i_paddr;
    apb_write_r  <= i_pwrite;
    apb_wdata_r  <= i_pwdata;
    apb_strb_r   <= i_pstrb;
  end

  always_comb begin
    if (!init_r) begin
      assume (i_penable == apb_access_r);
      if (apb_access_r) begin
        assume (i_psel);
        assume (i_paddr == apb_addr_r && i_pwrite == apb_write_r);
        assume (i_pwdata == apb_wdata_r && i_pstrb == apb_strb_r);
      end
    end
  end

  always_comb begin
    if (!init_r) begin
      // beats take the active bank and epoch, which change exactly at accepted commits
      assert (i_tag.bank == active_r && i_tag.epoch == epoch_r);
      if (past_live_r) begin
        assert ((i_tag.bank != past_tag_r.bank) == past_accepted_r);
      end

      // the bank in use is never loaded, nor a bank that a beat still has to read
      if (i_rst_n) begin
        assert (!i_bank_load[i_tag.bank]);
        assert ((i_bank_load & bank_needed) == '0);
      end
      for (int b = 0; b < 2; b++) begin
        if (past_live_r && bank_in_flight[b]) begin
          assert (i_banks[b] == past_banks_r[b]);
        end
      end
      if (past_live_r) begin
        assert (i_banks[past_tag_r.bank] == past_banks_r[past_tag_r.bank]);
      end

      // refused within the hold, accepted after it, and a refusal changes nothing
      if (i_rst_n && request) begin
        assert (i_pslverr == recent);
      end
      if (past_live_r && past_refused_r) begin
        assert (i_banks == past_banks_r && i_tag == past_tag_r);
      end
      if (past_live_r && past_accepted_r) begin
        assert (i_banks[i_tag.bank] == past_staging_r);
      end
      if (i_rst_n) begin
        assert (i_holding == recent);
      end

      // counters against the commits seen at the port
      assert (i_commit_count == commits_r && i_refuse_count == refusals_r);
      if (i_rst_n && commit_read) begin
        assert (i_prdata == past_commits_r);
      end
      if (i_rst_n && refuse_read) begin
        assert (i_prdata == past_refusals_r);
      end

      // invariants that make the proof inductive
      assert (int'(i_hold) == (recent ? HOLD - int'(age_r) : 0));
      assert (age_r != '0 && int'(age_r) <= HOLD);
      assert (entry_age_ok == '1);
    end
  end

  // reachability of refusals at the end of the hold, of a commit right after
  // it with a beat of the old bank at its select, and of the counts
  always_comb begin
    if (!init_r && i_rst_n) begin
      cover (refused && age_r == AGE_W'(HOLD - 1));
      cover (accepted && past_recent_r && commits_r == CD_CNT_W'(1)
          && entry_valid_r[HOLD-1] && entry_bank_r[HOLD-1] != active_r);
      cover (commit_read && i_prdata == CD_CNT_W'(2));
      cover (refuse_read && i_prdata == CD_CNT_W'(2));
    end
  end
`endif

`ifndef SYNTHESIS
  a_tag_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tag.bank == active_r && i_tag.epoch == epoch_r)
  else $error("beats do not take the active bank and epoch");

  a_commit_switch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accepted |=> i_tag.bank != $past(
      i_tag.bank
  ))
  else $error("accepted commit did not switch the active bank");

  a_switch_needs_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !accepted |=> i_tag.bank == $past(
      i_tag.bank
  ))
  else $error("active bank changed without an accepted commit");

  a_active_not_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_bank_load[i_tag.bank])
  else $error("active bank loaded");

  a_needed_not_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_bank_load & bank_needed) == '0)
  else $error("bank loaded before a beat of it reached its coefficient select");

  // banks and tags one cycle back, because Verilator takes no index from $past
  cd_tag_t            q_tag;
  cd_coef_set_t [1:0] q_banks;

  always_ff @(posedge i_clk) begin
    q_tag   <= i_tag;
    q_banks <= i_banks;
  end

  a_in_flight_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!bank_in_flight[0] || i_banks[0] == q_banks[0])
      && (!bank_in_flight[1] || i_banks[1] == q_banks[1]))
  else $error("bank of a beat in flight changed before its coefficient select");

  a_active_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      1'b1 |=> i_banks[q_tag.bank] == q_banks[q_tag.bank])
  else $error("active bank written");

  a_refuse_in_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) request |-> i_pslverr == recent)
  else $error("commit refusal does not follow the hold");

  a_holding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_holding == recent)
  else $error("holding differs from the hold of the last accepted commit");

  a_refused_keeps_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) refused |=> i_banks == $past(
      i_banks
  ) && i_tag == $past(
      i_tag
  ))
  else $error("refused commit changed a bank or the tag");

  a_commit_loads_staging :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accepted |=> i_banks[i_tag.bank] == $past(
      i_staging
  ))
  else $error("accepted commit did not load the staging copy");

  a_commit_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit_read |-> i_prdata == $past(
      commits_r
  ))
  else $error("COMMIT_COUNT differs from the accepted commits");

  a_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_commit_count == commits_r && i_refuse_count == refusals_r)
  else $error("commit or refusal counter differs from the commits seen at the port");

  a_hold_age :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(i_hold) == (recent ? HOLD - int'(age_r) : 0) && entry_age_ok == '1)
  else $error("hold counter or a beat of the idle bank disagrees with the last commit");

  a_refuse_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) refuse_read |-> i_prdata == $past(
      refusals_r
  ))
  else $error("REFUSE_COUNT differs from the refused commits");
`endif

endmodule

bind nc_cd_csr nc_cd_csr_formal u_formal (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_psel        (i_psel),
    .i_penable     (i_penable),
    .i_pwrite      (i_pwrite),
    .i_paddr       (i_paddr),
    .i_pwdata      (i_pwdata),
    .i_pstrb       (i_pstrb),
    .i_pready      (o_pready),
    .i_prdata      (o_prdata),
    .i_pslverr     (o_pslverr),
    .i_valid       (i_valid),
    .i_tag         (o_tag),
    .i_banks       (o_banks),
    .i_holding     (o_holding),
    .i_staging     (staging_r),
    .i_bank_load   (bank_load),
    .i_commit_count(commit_count_r),
    .i_refuse_count(refuse_count_r),
    .i_hold        (hold_r)
);
