module nc_eq_csr_formal
  import nc_eq_pkg::*;
  import nc_eq_csr_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_psel,
    input logic                  i_penable,
    input logic                  i_pwrite,
    input logic     [ADDR_W-1:0] i_paddr,
    input logic     [DATA_W-1:0] i_pwdata,
    input logic     [STRB_W-1:0] i_pstrb,
    input logic                  i_pready,
    input logic     [DATA_W-1:0] i_prdata,
    input logic                  i_pslverr,
    input logic                  i_bank,
    input eq_bank_t [       1:0] i_banks,
    input eq_bank_t              i_staging,
    input logic     [DATA_W-1:0] i_commit_count,
    input logic     [DATA_W-1:0] i_refuse_count,
    input logic     [$clog2(EQ_COMMIT_HOLD)-1:0] i_hold
);

  localparam int HOLD = EQ_COMMIT_HOLD;
  localparam int AGE_W = $clog2(HOLD + 1);

  // transfers seen at the port
  logic              access;
  logic              write;
  logic              request;
  logic              accepted;
  logic              refused;
  logic              clear;
  logic              commit_read;
  logic              refuse_read;

  // cycles since the last accepted commit, and the counts it implies
  logic [ AGE_W-1:0] age_r;
  logic              recent;
  logic [DATA_W-1:0] commits_r;
  logic [DATA_W-1:0] refusals_r;

  assign access = i_psel && i_penable && i_pready;
  assign write = access && i_pwrite && i_pstrb[0];
  assign request = write && i_paddr == ADDR_COMMIT && i_pwdata[COMMIT_GO];
  assign accepted = request && !i_pslverr;
  assign refused = request && i_pslverr;
  assign clear = write && i_paddr == ADDR_CTRL && i_pwdata[CTRL_CLEAR];
  assign commit_read = access && !i_pwrite && i_paddr == ADDR_COMMIT_COUNT;
  assign refuse_read = access && !i_pwrite && i_paddr == ADDR_REFUSE_COUNT;
  assign recent = age_r < AGE_W'(HOLD);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_r      <= AGE_W'(HOLD);
      commits_r  <= '0;
      refusals_r <= '0;
    end else begin
      if (accepted) begin
        age_r <= AGE_W'(1);
      end else if (recent) begin
        age_r <= age_r + 1'b1;
      end

      if (clear) begin
        commits_r  <= '0;
        refusals_r <= '0;
      end else begin
        commits_r  <= commits_r + DATA_W'(accepted);
        refusals_r <= refusals_r + DATA_W'(refused);
      end
    end
  end

  // values of the previous cycle
  logic                  past_live_r;
  logic                  past_accepted_r;
  logic                  past_refused_r;
  logic                  past_recent_r;
  logic                  past_bank_r;
  eq_bank_t [       1:0] past_banks_r;
  eq_bank_t              past_staging_r;
  logic     [DATA_W-1:0] past_commits_r;
  logic     [DATA_W-1:0] past_refusals_r;

  always_ff @(posedge i_clk) begin
    past_live_r     <= i_rst_n;
    past_accepted_r <= accepted;
    past_refused_r  <= refused;
    past_recent_r   <= recent;
    past_bank_r     <= i_bank;
    past_banks_r    <= i_banks;
    past_staging_r  <= i_staging;
    past_commits_r  <= commits_r;
    past_refusals_r <= refusals_r;
  end

`ifdef FORMAL
  logic             init_r = 1'b1;
  logic             apb_access_r;
  logic [ADDR_W-1:0] apb_addr_r;
  logic             apb_write_r;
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
    apb_access_r <= i_rst_n && i_psel && !(i_penable && i_pready);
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
      // the bank switches in the cycle after an accepted commit, and only then
      if (past_live_r) begin
        assert ((i_bank != past_bank_r) == past_accepted_r);
      end

      // refused within the hold, accepted after it
      if (i_rst_n && request) begin
        assert (i_pslverr == recent);
      end
      if (past_live_r && past_refused_r) begin
        assert (i_banks == past_banks_r && i_bank == past_bank_r);
      end

      // the active bank is never written, the old one not during the hold
      if (past_live_r) begin
        assert (i_banks[past_bank_r] == past_banks_r[past_bank_r]);
      end
      if (past_live_r && past_recent_r) begin
        assert (i_banks[!past_bank_r] == past_banks_r[!past_bank_r]);
      end
      if (past_live_r && past_accepted_r) begin
        assert (i_banks[i_bank] == past_staging_r);
      end

      // counters against the commits seen at the port
      assert (i_commit_count == commits_r && i_refuse_count == refusals_r);
      if (i_rst_n && commit_read) begin
        assert (i_prdata == past_commits_r);
      end
      if (i_rst_n && refuse_read) begin
        assert (i_prdata == past_refusals_r);
      end

      // hold counter against the age, which makes the proof inductive
      assert (int'(i_hold) == (recent ? HOLD - int'(age_r) : 0));
    end
  end

  // reachability of the first refused and the first accepted commit after a switch
  always_comb begin
    if (!init_r && i_rst_n) begin
      cover (refused && age_r == AGE_W'(HOLD - 1));
      cover (accepted && past_recent_r && commits_r == DATA_W'(1));
      cover (commit_read && i_prdata == DATA_W'(2));
    end
  end
`endif

`ifndef SYNTHESIS
  a_commit_switch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accepted |=> i_bank != $past(i_bank))
  else $error("accepted commit did not switch the active bank");

  a_switch_needs_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !accepted |=> i_bank == $past(i_bank))
  else $error("active bank changed without an accepted commit");

  a_refuse_in_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) request |-> i_pslverr == recent)
  else $error("commit refusal does not follow the hold");

  a_refused_keeps_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      refused |=> i_banks == $past(i_banks) && i_bank == $past(i_bank))
  else $error("refused commit changed a bank");

  // banks one cycle back, because Verilator takes no index from $past
  logic           bank_q;
  eq_bank_t [1:0] banks_q;

  always_ff @(posedge i_clk) begin
    bank_q  <= i_bank;
    banks_q <= i_banks;
  end

  a_active_bank_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      1'b1 |=> i_banks[bank_q] == banks_q[bank_q])
  else $error("active bank written");

  a_old_bank_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      recent |=> i_banks[!bank_q] == banks_q[!bank_q])
  else $error("bank of earlier beats written during the hold");

  a_commit_loads_staging :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accepted |=> i_banks[i_bank] == $past(i_staging))
  else $error("accepted commit did not load the staging copy");

  a_commit_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      commit_read |-> i_prdata == $past(commits_r))
  else $error("COMMIT_COUNT differs from the accepted commits");

  a_refuse_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      refuse_read |-> i_prdata == $past(refusals_r))
  else $error("REFUSE_COUNT differs from the refused commits");
`endif

endmodule

bind nc_eq_csr nc_eq_csr_formal u_formal (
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
    .i_bank        (o_bank),
    .i_banks       (o_banks),
    .i_staging     (staging_r),
    .i_commit_count(commit_count_r),
    .i_refuse_count(refuse_count_r),
    .i_hold        (hold_r)
);
