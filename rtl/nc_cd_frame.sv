module nc_cd_frame
  import nc_cd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                                   i_valid,
    input logic    [CD_SAMPLES-1:0][CD_SMP_W-1:0] i_x_smp_i,
    input logic    [CD_SAMPLES-1:0][CD_SMP_W-1:0] i_x_smp_q,
    input logic    [CD_SAMPLES-1:0][CD_SMP_W-1:0] i_y_smp_i,
    input logic    [CD_SAMPLES-1:0][CD_SMP_W-1:0] i_y_smp_q,
    input cd_tag_t                                i_tag,

    output logic                    o_valid,
    output cd_tag_t                 o_tag,
    output cd_cplx_t [CD_FFT_N-1:0] o_x_frame,
    output cd_cplx_t [CD_FFT_N-1:0] o_y_frame
);

  localparam int PARTS = 2;

  typedef logic [CD_POLS-1:0][PARTS-1:0][CD_SAMPLES-1:0][CD_SMP_W-1:0] beat_t;

  if (CD_SMP_W + CD_IN_SHIFT > CD_FFT_W || CD_FFT_N != 2 * CD_SAMPLES) begin : g_check_format
    $error("nc_cd_frame: a frame is two beats of scaled samples in transform words");
  end

  // The latest beat doubles as the history of the next one, so it is reset
  // like the history. The beat before it is the latest beat one cycle late,
  // which behind a valid frame is the previous valid beat, so it needs
  // neither reset nor enable.
  beat_t                                beat;
  beat_t                                beat_r;
  beat_t                                hist_r;
  logic                                 valid_r;
  cd_tag_t                              tag_r;
  cd_cplx_t [CD_POLS-1:0][CD_FFT_N-1:0] frame;

  function automatic cd_word_t scaled(logic [CD_SMP_W-1:0] sample);
    return cd_word_t'(signed'(sample)) <<< CD_IN_SHIFT;
  endfunction

  assign beat[0][0] = i_x_smp_i;
  assign beat[0][1] = i_x_smp_q;
  assign beat[1][0] = i_y_smp_i;
  assign beat[1][1] = i_y_smp_q;

  // input register and history
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int pol = 0; pol < CD_POLS; pol++) begin
        for (int part = 0; part < PARTS; part++) begin
          beat_r[pol][part] <= '0;
        end
      end
    end else if (i_valid) begin
      beat_r <= beat;
    end
  end

  always_ff @(posedge i_clk) begin
    hist_r <= beat_r;
  end

  // frame valid and tag
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      tag_r   <= '0;
    end else begin
      valid_r <= i_valid;
      tag_r   <= i_tag;
    end
  end

  // history first, then the beat, both scaled into transform words
  always_comb begin
    for (int pol = 0; pol < CD_POLS; pol++) begin
      for (int n = 0; n < CD_SAMPLES; n++) begin
        frame[pol][n].re            = scaled(hist_r[pol][0][n]);
        frame[pol][n].im            = scaled(hist_r[pol][1][n]);
        frame[pol][CD_SAMPLES+n].re = scaled(beat_r[pol][0][n]);
        frame[pol][CD_SAMPLES+n].im = scaled(beat_r[pol][1][n]);
      end
    end
  end

  assign o_valid   = valid_r;
  assign o_tag     = tag_r;
  assign o_x_frame = frame[0];
  assign o_y_frame = frame[1];

`ifndef SYNTHESIS
  a_valid_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> o_valid == $past(i_valid))
  else $error("frame valid does not follow the input valid by one cycle");

  a_tag_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |=> o_tag == $past(i_tag))
  else $error("frame tag differs from the tag of its entry cycle");

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid))
  else $error("unknown input valid");

  a_input_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(
      {i_tag, i_x_smp_i, i_x_smp_q, i_y_smp_i, i_y_smp_q}
  ))
  else $error("valid beat with unknown tag or samples");

  a_frame_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(
      {o_tag, o_x_frame, o_y_frame}
  ))
  else $error("valid frame with unknown tag or samples");
`endif

endmodule
