module nc_eq_taps
  import nc_eq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // gradient of beat e in cycle e+36
    input logic            i_valid,
    input logic            i_bank,
    input logic            i_suspend,
    input grad_set_t       i_grad,
    input eq_bank_t  [1:0] i_banks,

    // tap command, acts at the end of this cycle
    input  logic     i_cmd_valid,
    input  eq_cmd_e  i_cmd,
    input  acc_set_t i_staged,
    output acc_set_t o_snapshot,

    output tap_set_t o_taps,
    output logic     o_acc_sat
);

  // flat view of a tap set, the real part of each tap above its imaginary part
  localparam int COMPONENTS = 2 * EQ_FILTERS * EQ_TAPS;
  localparam int SUM_W = GRAD_W + 1;
  localparam int SHIFTED_W = GRAD_W + 2;
  localparam int SHIFT_LIMIT = GRAD_W + 1;
  localparam int DISCARD_W = $clog2(EQ_D_ADAPT);
  localparam int TAP_ROUND_W = ACC_W - ACC_SHIFT + 1;
  localparam int TAP_MAX = (1 << (TAP_W - 1)) - 1;
  localparam int TAP_MIN = -(1 << (TAP_W - 1));

  localparam int ACC_SET_W = $bits(acc_set_t);
  localparam int GRAD_SET_W = $bits(grad_set_t);

  if (ACC_SET_W != COMPONENTS * ACC_W || GRAD_SET_W != COMPONENTS * GRAD_W) begin : g_check_layout
    $error("nc_eq_taps: tap sets are not packed as real and imaginary components");
  end

  acc_t [COMPONENTS-1:0] acc_r;
  acc_t [COMPONENTS-1:0] acc_nxt;
  acc_t [COMPONENTS-1:0] prev_r;
  acc_t [COMPONENTS-1:0] prev_nxt;
  acc_t [COMPONENTS-1:0] updated;
  acc_t [COMPONENTS-1:0] replacement;
  acc_t [COMPONENTS-1:0] staged;
  acc_t [COMPONENTS-1:0] restart;
  acc_t [COMPONENTS-1:0] spike;
  acc_t [COMPONENTS-1:0] snapshot_r;
  grad_t [COMPONENTS-1:0] grad;
  grad_t [COMPONENTS-1:0] step_r;
  acc_t [COMPONENTS-1:0] leak_r;
  logic [COMPONENTS-1:0] clamped;
  tap_set_t taps_nxt;
  tap_set_t taps_r;

  eq_mode_e mode;
  logic freeze;
  logic [SHIFT_W-1:0] mu;
  logic [SHIFT_W-1:0] leak;
  logic update_r;
  logic [DISCARD_W-1:0] discard_r;
  logic lands;
  logic replace;
  logic capture;
  logic apply;
  logic acc_sat_r;

  function automatic int component(int filter, int tap, bit real_part);
    return 2 * (EQ_TAPS * filter + tap) + int'(real_part);
  endfunction

  // sign(v) * ((|v| + 2^(s-1)) >> s), formed as (v + 2^(s-1) - [v < 0]) >> s
  function automatic grad_t round_shift(grad_t value, logic [SHIFT_W-1:0] shift);
    logic [SHIFT_W-1:0] amount;
    logic [SHIFTED_W-1:0] below_half;
    logic signed [SHIFTED_W-1:0] biased;
    grad_t rounded;

    amount = (shift > SHIFT_W'(SHIFT_LIMIT)) ? SHIFT_W'(SHIFT_LIMIT) : shift;
    if (amount == '0) begin
      rounded = value;
    end else begin
      below_half = ~({SHIFTED_W{1'b1}} << (amount - 1'b1));
      biased = SHIFTED_W'(value) + signed'(below_half) + SHIFTED_W'(!value[GRAD_W-1]);
      rounded = GRAD_W'(biased >>> amount);
    end
    return rounded;
  endfunction

  function automatic acc_t keep_symmetric(acc_t value);
    return (value == acc_t'(-ACC_MAX - 1)) ? acc_t'(-ACC_MAX) : value;
  endfunction

  function automatic tap_t round_tap(acc_t value);
    logic signed [TAP_ROUND_W-1:0] rounded;
    tap_t tap;

    rounded = TAP_ROUND_W'(((ACC_W + 1)'(value) + (ACC_W + 1)'(1 << (ACC_SHIFT - 1))) >>> ACC_SHIFT);
    if (rounded > TAP_ROUND_W'(TAP_MAX)) begin
      tap = tap_t'(TAP_MAX);
    end else if (rounded < TAP_ROUND_W'(TAP_MIN)) begin
      tap = tap_t'(TAP_MIN);
    end else begin
      tap = tap_t'(rounded);
    end
    return tap;
  endfunction

  assign grad   = i_grad;
  assign spike  = centre_spike();

  // step-size and leak shifts of the beat's bank
  assign mode   = i_banks[i_bank].mode;
  assign freeze = i_banks[i_bank].freeze;
  assign leak   = i_banks[i_bank].leak;

  always_comb begin
    case (mode)
      MODE_CMA: mu = i_banks[i_bank].mu_cma;
      MODE_RDE: mu = i_banks[i_bank].mu_rde;
      default:  mu = i_banks[i_bank].mu_dd;
    endcase
  end

  // An update that lands at the end of this cycle moves h_prev to h, so the
  // leak of the next beat is taken from h in that case. A command that lands
  // now discards the next update, which makes its leak term a don't-care.
  assign lands = update_r && (discard_r == '0);

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < COMPONENTS; c++) begin
      step_r[c] <= round_shift(grad[c], mu);
      if (leak == '0) begin
        leak_r[c] <= '0;
      end else begin
        leak_r[c] <= ACC_W'(round_shift(GRAD_W'(lands ? acc_r[c] : prev_r[c]), leak));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      update_r <= 1'b0;
    end else begin
      update_r <= i_valid && !i_suspend && !freeze;
    end
  end

  // commands
  assign replace = i_cmd_valid && (i_cmd == CMD_LOAD || i_cmd == CMD_CENTRE || i_cmd == CMD_ORTHO);
  assign capture = i_cmd_valid && (i_cmd == CMD_CAPTURE);
  assign apply   = update_r && !replace && (discard_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      discard_r <= '0;
    end else if (replace) begin
      discard_r <= DISCARD_W'(EQ_D_ADAPT - 1);
    end else if (discard_r != '0) begin
      discard_r <= discard_r - 1'b1;
    end
  end

  // orthogonal restart: h_yy[n] = conj(h_xx[14-n]), h_yx[n] = -conj(h_xy[14-n])
  always_comb begin
    staged  = i_staged;
    restart = acc_r;
    for (int c = 0; c < COMPONENTS; c++) begin
      staged[c] = keep_symmetric(staged[c]);
    end
    for (int n = 0; n < EQ_TAPS; n++) begin
      restart[component(F_YY, n, 1)] = acc_r[component(F_XX, EQ_TAPS-1-n, 1)];
      restart[component(F_YY, n, 0)] = -acc_r[component(F_XX, EQ_TAPS-1-n, 0)];
      restart[component(F_YX, n, 1)] = -acc_r[component(F_XY, EQ_TAPS-1-n, 1)];
      restart[component(F_YX, n, 0)] = acc_r[component(F_XY, EQ_TAPS-1-n, 0)];
    end

    case (i_cmd)
      CMD_LOAD:   replacement = staged;
      CMD_CENTRE: replacement = spike;
      default:    replacement = restart;
    endcase
  end

  // update: h - rs(g, MU) - rs(h_prev, LEAK), clamped to the symmetric range
  always_comb begin
    for (int c = 0; c < COMPONENTS; c++) begin
      logic signed [SUM_W-1:0] sum;

      sum = SUM_W'(acc_r[c]) - SUM_W'(step_r[c]) - SUM_W'(leak_r[c]);
      clamped[c] = sum > SUM_W'(ACC_MAX) || sum < SUM_W'(-ACC_MAX);
      if (sum > SUM_W'(ACC_MAX)) begin
        updated[c] = acc_t'(ACC_MAX);
      end else if (sum < SUM_W'(-ACC_MAX)) begin
        updated[c] = acc_t'(-ACC_MAX);
      end else begin
        updated[c] = ACC_W'(sum);
      end
    end

    if (replace) begin
      acc_nxt  = replacement;
      prev_nxt = replacement;
    end else if (apply) begin
      acc_nxt  = updated;
      prev_nxt = acc_r;
    end else begin
      acc_nxt  = acc_r;
      prev_nxt = prev_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r     <= spike;
      prev_r    <= spike;
      acc_sat_r <= 1'b0;
    end else begin
      acc_r     <= acc_nxt;
      prev_r    <= prev_nxt;
      acc_sat_r <= apply && (|clamped);
    end
  end

  // snapshot of the taps at the start of the capture cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snapshot_r <= '0;
    end else if (capture) begin
      snapshot_r <= acc_r;
    end
  end

  // taps for the filter
  always_comb begin
    for (int f = 0; f < EQ_FILTERS; f++) begin
      for (int n = 0; n < EQ_TAPS; n++) begin
        taps_nxt[f][n].re = round_tap(acc_r[component(f, n, 1)]);
        taps_nxt[f][n].im = round_tap(acc_r[component(f, n, 0)]);
      end
    end
  end

  // The rounded spike is loaded in reset, because a beat entering in the
  // first cycle after reset reads the taps as they stand in reset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int f = 0; f < EQ_FILTERS; f++) begin
        for (int n = 0; n < EQ_TAPS; n++) begin
          taps_r[f][n].re <= round_tap(spike[component(f, n, 1)]);
          taps_r[f][n].im <= round_tap(spike[component(f, n, 0)]);
        end
      end
    end else begin
      taps_r <= taps_nxt;
    end
  end

  assign o_taps     = taps_r;
  assign o_snapshot = snapshot_r;
  assign o_acc_sat  = acc_sat_r;

`ifndef SYNTHESIS
  // every accumulator and h_prev stays inside the symmetric range
  logic range_ok;

  always_comb begin
    range_ok = 1'b1;
    for (int c = 0; c < COMPONENTS; c++) begin
      if (acc_r[c] < acc_t'(-ACC_MAX) || prev_r[c] < acc_t'(-ACC_MAX)) begin
        range_ok = 1'b0;
      end
    end
  end

  a_symmetric_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) range_ok)
  else $error("tap accumulator at -2^23");

  a_discard_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(discard_r) < EQ_D_ADAPT)
  else $error("discard window longer than the adaptation delay");

  a_discard_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      replace |=> discard_r == DISCARD_W'(EQ_D_ADAPT - 1))
  else $error("tap command did not open the discard window");

  a_command_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_valid |=> !i_cmd_valid)
  else $error("tap commands in consecutive cycles");

  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_valid, i_cmd_valid, update_r, discard_r}
  ))
  else $error("unknown control input or state in the tap unit");

  a_sat_after_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_acc_sat |-> $past(apply))
  else $error("accumulator saturation without an applied update");
`endif

endmodule
