module nc_cd_top
  import nc_cd_pkg::*;
  import nc_cd_csr_pkg::ADDR_W;
  import nc_cd_csr_pkg::DATA_W;
  import nc_cd_csr_pkg::STRB_W;
(
    input logic i_clk,
    input logic i_rst_n,

    // apb4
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

    // input beat
    input logic                                i_valid,
    input logic [CD_SAMPLES-1:0][CD_SMP_W-1:0] i_x_smp_i,
    input logic [CD_SAMPLES-1:0][CD_SMP_W-1:0] i_x_smp_q,
    input logic [CD_SAMPLES-1:0][CD_SMP_W-1:0] i_y_smp_i,
    input logic [CD_SAMPLES-1:0][CD_SMP_W-1:0] i_y_smp_q,

    // output beat
    output logic                                o_valid,
    output logic [CD_SAMPLES-1:0][CD_SMP_W-1:0] o_x_smp_i,
    output logic [CD_SAMPLES-1:0][CD_SMP_W-1:0] o_x_smp_q,
    output logic [CD_SAMPLES-1:0][CD_SMP_W-1:0] o_y_smp_i,
    output logic [CD_SAMPLES-1:0][CD_SMP_W-1:0] o_y_smp_q,
    output logic [CD_EPOCH_W-1:0]               o_epoch
);

  localparam int POL_X = 0;
  localparam int POL_Y = 1;

  // cycles from the frame stage and from each saturation place to the inverse output
  localparam int EPOCH_DELAY = 2 * CD_FFT_LAT + CD_COEF_LAT;
  localparam int FWD_SAT_DELAY = CD_FFT_LAT + CD_COEF_LAT;
  localparam int MUL_SAT_DELAY = CD_FFT_LAT;

  // registers, banks and events
  cd_tag_t                                                         entry_tag;
  cd_coef_set_t [            1:0]                                  banks;
  logic                                                            holding;
  logic         [    CD_POLS-1:0][    CD_PLACES-1:0]               events;

  // frame
  logic                                                            frame_valid;
  cd_tag_t                                                         frame_tag;
  cd_cplx_t     [    CD_POLS-1:0][     CD_FFT_N-1:0]               frame;

  // per polarization chain
  logic         [    CD_POLS-1:0]                                  fwd_valid;
  cd_cplx_t     [    CD_POLS-1:0][     CD_FFT_N-1:0]               fwd_bins;
  logic         [    CD_POLS-1:0]                                  fwd_sat;
  logic         [    CD_POLS-1:0]                                  mul_valid;
  cd_cplx_t     [    CD_POLS-1:0][     CD_FFT_N-1:0]               mul_bins;
  logic         [    CD_POLS-1:0]                                  mul_sat;
  logic         [    CD_POLS-1:0]                                  inv_valid;
  cd_cplx_t     [    CD_POLS-1:0][     CD_FFT_N-1:0]               inv_data;
  logic         [    CD_POLS-1:0]                                  inv_sat;
  logic         [    CD_POLS-1:0][    CD_PLACES-2:0]               inv_events;
  logic         [    CD_POLS-1:0]                                  out_valid;
  logic         [    CD_POLS-1:0][   CD_SAMPLES-1:0][CD_SMP_W-1:0] out_smp_i;
  logic         [    CD_POLS-1:0][   CD_SAMPLES-1:0][CD_SMP_W-1:0] out_smp_q;
  logic         [    CD_POLS-1:0][   CD_EPOCH_W-1:0]               out_epoch;

  // delay lines beside the datapath
  logic         [EPOCH_DELAY-1:0][   CD_EPOCH_W-1:0]               epoch_line_r;
  logic         [    CD_POLS-1:0][FWD_SAT_DELAY-1:0]               fwd_sat_line_r;
  logic         [    CD_POLS-1:0][MUL_SAT_DELAY-1:0]               mul_sat_line_r;

  nc_cd_csr u_csr (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_psel   (i_psel),
      .i_penable(i_penable),
      .i_pwrite (i_pwrite),
      .i_paddr  (i_paddr),
      .i_pwdata (i_pwdata),
      .i_pstrb  (i_pstrb),
      .i_pprot  (i_pprot),
      .o_pready (o_pready),
      .o_prdata (o_prdata),
      .o_pslverr(o_pslverr),
      .i_valid  (i_valid),
      .i_events (events),
      .o_tag    (entry_tag),
      .o_banks  (banks),
      .o_holding(holding)
  );

  nc_cd_frame u_frame (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (i_valid),
      .i_x_smp_i(i_x_smp_i),
      .i_x_smp_q(i_x_smp_q),
      .i_y_smp_i(i_y_smp_i),
      .i_y_smp_q(i_y_smp_q),
      .i_tag    (entry_tag),
      .o_valid  (frame_valid),
      .o_tag    (frame_tag),
      .o_x_frame(frame[POL_X]),
      .o_y_frame(frame[POL_Y])
  );

  for (genvar p = 0; p < CD_POLS; p++) begin : g_pol
    nc_cd_fft #(
        .INVERSE(1'b0)
    ) u_fwd (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(frame_valid),
        .i_data (frame[p]),
        .o_valid(fwd_valid[p]),
        .o_data (fwd_bins[p]),
        .o_sat  (fwd_sat[p])
    );

    nc_cd_coef u_coef (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_tag_valid(frame_valid),
        .i_tag_bank (frame_tag.bank),
        .i_banks    (banks),
        .i_valid    (fwd_valid[p]),
        .i_bins     (fwd_bins[p]),
        .o_valid    (mul_valid[p]),
        .o_bins     (mul_bins[p]),
        .o_sat      (mul_sat[p])
    );

    nc_cd_fft #(
        .INVERSE(1'b1)
    ) u_inv (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(mul_valid[p]),
        .i_data (mul_bins[p]),
        .o_valid(inv_valid[p]),
        .o_data (inv_data[p]),
        .o_sat  (inv_sat[p])
    );

    // saturation events of the beat, aligned with the inverse output
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        fwd_sat_line_r[p] <= '0;
        mul_sat_line_r[p] <= '0;
      end else begin
        fwd_sat_line_r[p] <= {fwd_sat_line_r[p][FWD_SAT_DELAY-2:0], fwd_valid[p] && fwd_sat[p]};
        mul_sat_line_r[p] <= {mul_sat_line_r[p][MUL_SAT_DELAY-2:0], mul_valid[p] && mul_sat[p]};
      end
    end

    assign inv_events[p][PLACE_FWD] = fwd_sat_line_r[p][FWD_SAT_DELAY-1];
    assign inv_events[p][PLACE_MUL] = mul_sat_line_r[p][MUL_SAT_DELAY-1];
    assign inv_events[p][PLACE_INV] = inv_sat[p];

    nc_cd_out u_out (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_valid (inv_valid[p]),
        .i_data  (inv_data[p]),
        .i_epoch (epoch_line_r[EPOCH_DELAY-1]),
        .i_sat   (inv_events[p]),
        .o_valid (out_valid[p]),
        .o_smp_i (out_smp_i[p]),
        .o_smp_q (out_smp_q[p]),
        .o_epoch (out_epoch[p]),
        .o_events(events[p])
    );
  end

  // epoch of the frame, aligned with the inverse output
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_line_r <= '0;
    end else begin
      epoch_line_r <= {epoch_line_r[EPOCH_DELAY-2:0], frame_tag.epoch};
    end
  end

  assign o_valid   = out_valid[POL_X];
  assign o_x_smp_i = out_smp_i[POL_X];
  assign o_x_smp_q = out_smp_q[POL_X];
  assign o_y_smp_i = out_smp_i[POL_Y];
  assign o_y_smp_q = out_smp_q[POL_Y];
  assign o_epoch   = out_epoch[POL_X];

`ifndef SYNTHESIS
  logic [CD_LAT-1:0] valid_trace_r;
  cd_tag_t [CD_LAT-1:0] tag_trace_r;

  // entry valid and tag, element k is k + 1 cycles old
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_trace_r <= '0;
      tag_trace_r   <= '0;
    end else begin
      valid_trace_r <= {valid_trace_r[CD_LAT-2:0], i_valid};
      tag_trace_r   <= {tag_trace_r[CD_LAT-2:0], entry_tag};
    end
  end

  // fixed latency of every step, and both polarizations in step
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      frame_valid == valid_trace_r[CD_FRAME_LAT-1] && (!frame_valid || frame_tag == tag_trace_r[
      CD_FRAME_LAT-1]))
  else $error("frame valid or tag off the entry");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fwd_valid == {CD_POLS{valid_trace_r[CD_HOLD-1]}})
  else $error("forward transform valid off its latency");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mul_valid == {CD_POLS{valid_trace_r[CD_HOLD+CD_COEF_LAT-1]}})
  else $error("multiply valid off its latency");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      inv_valid == {CD_POLS{valid_trace_r[CD_LAT-CD_OUT_LAT-1]}})
  else $error("inverse transform valid off its latency");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_valid == {CD_POLS{valid_trace_r[CD_LAT-1]}})
  else $error("output valid off the fixed latency");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> o_epoch == tag_trace_r[CD_LAT-1].epoch && out_epoch[POL_Y] == o_epoch)
  else $error("output beat carries the wrong epoch");

  // a beat that has not yet read its bank and carries the idle one holds off commits
  for (genvar k = 0; k < CD_HOLD - 1; k++) begin : g_hold_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_trace_r[k] && tag_trace_r[k].bank != entry_tag.bank |-> holding)
    else $error("commit allowed while a beat of the old bank is before its coefficient select");
  end
`endif

endmodule
