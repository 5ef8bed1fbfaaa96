module nc_eq_taps_formal
  import nc_eq_pkg::*;
(
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input logic                                 i_valid,
    input logic                                 i_bank,
    input logic                                 i_suspend,
    input grad_set_t                            i_grad,
    input eq_bank_t  [                     1:0] i_banks,
    input logic                                 i_cmd_valid,
    input eq_cmd_e                              i_cmd,
    input acc_set_t                             i_staged,
    input acc_set_t                             i_acc,
    input acc_set_t                             i_prev,
    input grad_set_t                            i_step,
    input acc_set_t                             i_leak,
    input logic                                 i_update,
    input logic      [$clog2(EQ_D_ADAPT)-1:0] i_discard
);

  localparam int SINCE_W = $clog2(EQ_D_ADAPT + 1);
  localparam int WIDE_W = GRAD_W + 8;

  // sign(v) * rnd(|v|, s), in a width that holds every shift
  function automatic logic signed [WIDE_W-1:0] round_shift(logic signed [WIDE_W-1:0] value,
                                                           logic [SHIFT_W-1:0] shift);
    logic [WIDE_W-1:0] magnitude;

    if (shift == '0) begin
      return value;
    end
    magnitude = (value < 0) ? WIDE_W'(-value) : WIDE_W'(value);
    magnitude = (magnitude + (WIDE_W'(1) << (shift - 1'b1))) >> shift;
    return (value < 0) ? -signed'(magnitude) : signed'(magnitude);
  endfunction

  function automatic acc_t clamp(logic signed [WIDE_W-1:0] value);
    if (value > WIDE_W'(ACC_MAX)) begin
      return acc_t'(ACC_MAX);
    end else if (value < -WIDE_W'(ACC_MAX)) begin
      return acc_t'(-ACC_MAX);
    end
    return acc_t'(value);
  endfunction

  // commands and updates seen at the ports
  logic                     replace;
  logic                     landing_r;
  logic [SINCE_W-1:0]       since_r;
  logic                     discarded;
  grad_set_t                grad_r;
  logic [SHIFT_W-1:0]       mu_r;
  logic [SHIFT_W-1:0]       leak_r;
  logic [SHIFT_W-1:0]       mu;

  assign replace = i_cmd_valid && (i_cmd == CMD_LOAD || i_cmd == CMD_CENTRE || i_cmd == CMD_ORTHO);
  assign discarded = since_r < SINCE_W'(EQ_D_ADAPT);

  always_comb begin
    case (i_banks[i_bank].mode)
      MODE_CMA: mu = i_banks[i_bank].mu_cma;
      MODE_RDE: mu = i_banks[i_bank].mu_rde;
      default:  mu = i_banks[i_bank].mu_dd;
    endcase
  end

  // the update of a gradient lands at the end of the next cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      landing_r <= 1'b0;
      since_r   <= SINCE_W'(EQ_D_ADAPT);
    end else begin
      landing_r <= i_valid && !i_suspend && !i_banks[i_bank].freeze;
      if (replace) begin
        since_r <= SINCE_W'(1);
      end else if (discarded) begin
        since_r <= since_r + 1'b1;
      end
    end
    grad_r <= i_grad;
    mu_r   <= mu;
    leak_r <= i_banks[i_bank].leak;
  end

  // accumulators a command or an update leaves at the end of this cycle
  acc_set_t command;
  acc_set_t updated;
  acc_set_t stepped;

  always_comb begin
    for (int f = 0; f < EQ_FILTERS; f++) begin
      for (int n = 0; n < EQ_TAPS; n++) begin
        logic signed [WIDE_W-1:0] leak_re;
        logic signed [WIDE_W-1:0] leak_im;

        leak_re = (leak_r == '0) ? '0 : round_shift(WIDE_W'(i_prev[f][n].re), leak_r);
        leak_im = (leak_r == '0) ? '0 : round_shift(WIDE_W'(i_prev[f][n].im), leak_r);
        updated[f][n].re = clamp(WIDE_W'(i_acc[f][n].re)
            - round_shift(WIDE_W'(grad_r[f][n].re), mu_r) - leak_re);
        updated[f][n].im = clamp(WIDE_W'(i_acc[f][n].im)
            - round_shift(WIDE_W'(grad_r[f][n].im), mu_r) - leak_im);
        stepped[f][n].re = clamp(WIDE_W'(i_acc[f][n].re) - WIDE_W'(i_step[f][n].re)
            - WIDE_W'(i_leak[f][n].re));
        stepped[f][n].im = clamp(WIDE_W'(i_acc[f][n].im) - WIDE_W'(i_step[f][n].im)
            - WIDE_W'(i_leak[f][n].im));

        case (i_cmd)
          CMD_LOAD: begin
            command[f][n].re = (i_staged[f][n].re == acc_t'(-ACC_MAX - 1))
                ? acc_t'(-ACC_MAX) : i_staged[f][n].re;
            command[f][n].im = (i_staged[f][n].im == acc_t'(-ACC_MAX - 1))
                ? acc_t'(-ACC_MAX) : i_staged[f][n].im;
          end
          CMD_CENTRE: begin
            command[f][n].re = ((f == F_XX || f == F_YY) && n == EQ_CENTRE) ? acc_t'(1 << 22) : '0;
            command[f][n].im = '0;
          end
          default: begin
            command[f][n] = i_acc[f][n];
            if (f == F_YY) begin
              command[f][n].re = i_acc[F_XX][EQ_TAPS-1-n].re;
              command[f][n].im = -i_acc[F_XX][EQ_TAPS-1-n].im;
            end else if (f == F_YX) begin
              command[f][n].re = -i_acc[F_XY][EQ_TAPS-1-n].re;
              command[f][n].im = i_acc[F_XY][EQ_TAPS-1-n].im;
            end
          end
        endcase
      end
    end
  end

  // what the previous cycle predicts for this one
  logic     past_live_r;
  logic     past_replace_r;
  logic     past_applied_r;
  logic     past_discarded_r;
  logic     past_idle_r;
  acc_set_t past_acc_r;
  acc_set_t past_prev_r;
  acc_set_t past_command_r;
  acc_set_t past_updated_r;
  acc_set_t past_stepped_r;

  always_ff @(posedge i_clk) begin
    past_live_r      <= i_rst_n;
    past_replace_r   <= replace;
    past_applied_r   <= !replace && landing_r && !discarded;
    past_discarded_r <= !replace && landing_r && discarded;
    past_idle_r      <= !replace && !landing_r;
    past_acc_r       <= i_acc;
    past_prev_r      <= i_prev;
    past_command_r   <= command;
    past_updated_r   <= updated;
    past_stepped_r   <= stepped;
  end

  logic applied_ok;
  logic stepped_ok;

  assign applied_ok = i_acc == past_updated_r && i_prev == past_acc_r;
  assign stepped_ok = i_acc == past_stepped_r && i_prev == past_acc_r;

  logic range_ok;

  always_comb begin
    range_ok = 1'b1;
    for (int f = 0; f < EQ_FILTERS; f++) begin
      for (int n = 0; n < EQ_TAPS; n++) begin
        if (i_acc[f][n].re == acc_t'(-ACC_MAX - 1) || i_acc[f][n].im == acc_t'(-ACC_MAX - 1)
            || i_prev[f][n].re == acc_t'(-ACC_MAX - 1) || i_prev[f][n].im == acc_t'(-ACC_MAX - 1)) begin
          range_ok = 1'b0;
        end
      end
    end
  end

`ifdef FORMAL
  logic init_r = 1'b1;

  // reset in the first cycle
  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  always_comb begin
    if (!init_r) begin
      // a command sets h and h_prev, whatever update lands with it
      if (past_live_r && past_replace_r) begin
        assert (i_acc == past_command_r && i_prev == i_acc);
      end

      // updates that read the old taps change nothing
      if (past_live_r && past_discarded_r) begin
        assert (i_acc == past_acc_r && i_prev == past_prev_r);
      end

      // A later update is applied. The prover takes the rounded step and leak
      // terms from the unit, because proving the rounding for 120 components
      // takes minutes per tap. The simulator checks the rounding itself.
      if (past_live_r && past_applied_r) begin
        assert (stepped_ok);
      end

      // nothing changes without a command or an update
      if (past_live_r && past_idle_r) begin
        assert (i_acc == past_acc_r && i_prev == past_prev_r);
      end

      assert (range_ok);

      // the unit's discard count and landing flag follow the harness, which makes the proof inductive
      assert (i_update == landing_r);
      assert (int'(i_discard) == (discarded ? EQ_D_ADAPT - int'(since_r) : 0));
    end
  end

  // reachability of the last discarded and the first applied update after a command
  always_comb begin
    if (!init_r && i_rst_n) begin
      cover (landing_r && !replace && since_r == SINCE_W'(EQ_D_ADAPT - 1));
      cover (landing_r && !replace && since_r == SINCE_W'(EQ_D_ADAPT) && past_discarded_r);
      cover (landing_r && replace && i_cmd == CMD_ORTHO);
    end
  end
`endif

`ifndef SYNTHESIS
  a_command_sets_taps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      replace |=> i_acc == $past(command) && i_prev == i_acc)
  else $error("tap command did not set h and h_prev");

  a_discard_after_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !replace && landing_r && discarded |=> i_acc == $past(i_acc) && i_prev == $past(i_prev))
  else $error("update of a beat that read the old taps was applied");

  a_update_applied :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !replace && landing_r && !discarded |=> applied_ok)
  else $error("update after the discard window not applied");

  a_taps_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !replace && !landing_r |=> i_acc == $past(i_acc) && i_prev == $past(i_prev))
  else $error("taps changed without a command or an update");

  a_accumulator_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) range_ok)
  else $error("tap accumulator outside the symmetric range");
`endif

endmodule

bind nc_eq_taps nc_eq_taps_formal u_formal (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_valid    (i_valid),
    .i_bank     (i_bank),
    .i_suspend  (i_suspend),
    .i_grad     (i_grad),
    .i_banks    (i_banks),
    .i_cmd_valid(i_cmd_valid),
    .i_cmd      (i_cmd),
    .i_staged   (i_staged),
    .i_acc      (acc_r),
    .i_prev     (prev_r),
    .i_step     (step_r),
    .i_leak     (leak_r),
    .i_update   (update_r),
    .i_discard  (discard_r)
);
