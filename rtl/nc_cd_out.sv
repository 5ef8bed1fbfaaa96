module nc_cd_out
  import nc_cd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // inverse frame with the epoch of its beat and its FWD, MUL and INV events
    input logic                      i_valid,
    input cd_cplx_t [  CD_FFT_N-1:0] i_data,
    input logic     [CD_EPOCH_W-1:0] i_epoch,
    input logic     [ CD_PLACES-2:0] i_sat,

    output logic                                o_valid,
    output logic [CD_SAMPLES-1:0][CD_SMP_W-1:0] o_smp_i,
    output logic [CD_SAMPLES-1:0][CD_SMP_W-1:0] o_smp_q,
    output logic [CD_EPOCH_W-1:0]               o_epoch,

    // one cycle after the beat
    output logic [CD_PLACES-1:0] o_events
);

  localparam int ROUNDED_W = CD_FFT_W + 1 - CD_OUT_SHIFT;
  localparam int SMP_MAX = (1 << (CD_SMP_W - 1)) - 1;
  localparam int SMP_MIN = -(1 << (CD_SMP_W - 1));

  typedef logic signed [CD_FFT_W:0] wide_t;
  typedef logic signed [ROUNDED_W-1:0] rounded_t;

  localparam wide_t HALF = wide_t'(1 << (CD_OUT_SHIFT - 1));

  if (ROUNDED_W <= CD_SMP_W || int'(PLACE_OUT) != CD_PLACES - 1) begin : g_check_format
    $error("nc_cd_out: the rounded word must hold the clamp, and OUT must be the last place");
  end

  rounded_t [CD_SAMPLES-1:0][1:0]               rounded;
  logic     [CD_SAMPLES-1:0][1:0]               clamped;
  logic     [CD_SAMPLES-1:0][1:0][CD_SMP_W-1:0] smp;
  logic     [CD_SAMPLES-1:0][1:0][CD_SMP_W-1:0] smp_r;
  logic                                         valid_r;
  logic     [CD_EPOCH_W-1:0]                    epoch_r;
  logic     [ CD_PLACES-1:0]                    events_r;
  logic     [ CD_PLACES-1:0]                    events_out_r;

  function automatic rounded_t round_down(cd_word_t word);
    return ROUNDED_W'((wide_t'(word) + HALF) >>> CD_OUT_SHIFT);
  endfunction

  // second half of the frame, rounded and clamped to the sample range
  always_comb begin
    for (int m = 0; m < CD_SAMPLES; m++) begin
      rounded[m][0] = round_down(i_data[CD_SAMPLES+m].re);
      rounded[m][1] = round_down(i_data[CD_SAMPLES+m].im);
      for (int part = 0; part < 2; part++) begin
        if (rounded[m][part] > rounded_t'(SMP_MAX)) begin
          smp[m][part]     = CD_SMP_W'(SMP_MAX);
          clamped[m][part] = 1'b1;
        end else if (rounded[m][part] < rounded_t'(SMP_MIN)) begin
          smp[m][part]     = CD_SMP_W'(SMP_MIN);
          clamped[m][part] = 1'b1;
        end else begin
          smp[m][part]     = CD_SMP_W'(rounded[m][part]);
          clamped[m][part] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    smp_r <= smp;
  end

  // valid, epoch and events of the output beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r      <= 1'b0;
      epoch_r      <= '0;
      events_r     <= '0;
      events_out_r <= '0;
    end else begin
      valid_r      <= i_valid;
      epoch_r      <= i_epoch;
      events_r     <= i_valid ? {|clamped, i_sat} : '0;
      events_out_r <= events_r;
    end
  end

  for (genvar m = 0; m < CD_SAMPLES; m++) begin : g_smp
    assign o_smp_i[m] = smp_r[m][0];
    assign o_smp_q[m] = smp_r[m][1];
  end

  assign o_valid  = valid_r;
  assign o_epoch  = epoch_r;
  assign o_events = events_out_r;

`ifndef SYNTHESIS
  a_valid_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> o_valid == $past(i_valid))
  else $error("output valid does not follow the inverse frame by one cycle");

  a_epoch_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |=> o_epoch == $past(i_epoch))
  else $error("output epoch differs from the epoch of its frame");

  a_events_with_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|o_events) |-> $past(o_valid))
  else $error("saturation event without an output beat in the cycle before");

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid))
  else $error("unknown valid at the output unit");

  a_input_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(
      {i_data[CD_FFT_N-1:CD_SAMPLES], i_epoch, i_sat}
  ))
  else $error("valid inverse frame with unknown samples, epoch or events");

  a_output_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(
      {o_smp_i, o_smp_q, o_epoch}
  ))
  else $error("valid output beat with unknown samples or epoch");
`endif

endmodule
