module nc_cd_frame_formal
  import nc_cd_pkg::*;
(
    input logic                                                                  i_clk,
    input logic                                                                  i_rst_n,
    input logic                                                                  i_valid,
    input logic     [CD_SAMPLES-1:0][CD_SMP_W-1:0]                               i_x_smp_i,
    input logic     [CD_SAMPLES-1:0][CD_SMP_W-1:0]                               i_x_smp_q,
    input logic     [CD_SAMPLES-1:0][CD_SMP_W-1:0]                               i_y_smp_i,
    input logic     [CD_SAMPLES-1:0][CD_SMP_W-1:0]                               i_y_smp_q,
    input cd_tag_t                                                               i_tag,
    input logic                                                                  i_frame_valid,
    input cd_tag_t                                                               i_frame_tag,
    input cd_cplx_t [  CD_FFT_N-1:0]                                             i_x_frame,
    input cd_cplx_t [  CD_FFT_N-1:0]                                             i_y_frame,
    input logic     [   CD_POLS-1:0][         1:0][CD_SAMPLES-1:0][CD_SMP_W-1:0] i_history
);

  localparam int COUNT_W = 4;

  typedef logic [CD_POLS-1:0][1:0][CD_SAMPLES-1:0][CD_SMP_W-1:0] beat_t;
  typedef cd_cplx_t [CD_POLS-1:0][CD_SAMPLES-1:0] half_t;

  // beats seen at the port
  logic                entered;
  beat_t               beat;
  half_t               beat_words;
  half_t               frame_low;
  half_t               frame_high;

  // last valid beat, and the beats and frames seen since reset
  beat_t               last_r;
  half_t               last_words;
  logic  [COUNT_W-1:0] beats_r;
  logic  [COUNT_W-1:0] frames_r;

  function automatic half_t words_of(beat_t samples);
    half_t words;

    for (int pol = 0; pol < CD_POLS; pol++) begin
      for (int n = 0; n < CD_SAMPLES; n++) begin
        words[pol][n].re = cd_word_t'(signed'(samples[pol][0][n])) <<< CD_IN_SHIFT;
        words[pol][n].im = cd_word_t'(signed'(samples[pol][1][n])) <<< CD_IN_SHIFT;
      end
    end
    return words;
  endfunction

  assign entered = i_rst_n && i_valid;
  assign beat[0][0] = i_x_smp_i;
  assign beat[0][1] = i_x_smp_q;
  assign beat[1][0] = i_y_smp_i;
  assign beat[1][1] = i_y_smp_q;
  assign beat_words = words_of(beat);
  assign last_words = words_of(last_r);

  always_comb begin
    for (int n = 0; n < CD_SAMPLES; n++) begin
      frame_low[0][n]  = i_x_frame[n];
      frame_low[1][n]  = i_y_frame[n];
      frame_high[0][n] = i_x_frame[CD_SAMPLES+n];
      frame_high[1][n] = i_y_frame[CD_SAMPLES+n];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r   <= beat_t'(0);
      beats_r  <= '0;
      frames_r <= '0;
    end else begin
      if (entered) begin
        last_r <= beat;
      end
      beats_r  <= beats_r + COUNT_W'(entered);
      frames_r <= frames_r + COUNT_W'(i_frame_valid);
    end
  end

`ifdef FORMAL
  logic    init_r = 1'b1;
  logic    expect_valid_r;
  cd_tag_t expect_tag_r;
  half_t   expect_low_r;
  half_t   expect_high_r;

  // what the frame of the next cycle must hold
  always_ff @(posedge i_clk) begin
    expect_valid_r <= entered;
    expect_tag_r   <= i_tag;
    expect_low_r   <= last_words;
    expect_high_r  <= beat_words;
  end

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
      // one frame for every beat, in the cycle after its entry
      assert (i_frame_valid == expect_valid_r);
      assert (beats_r - frames_r == COUNT_W'(i_frame_valid));

      // the frame is the last valid beat before it, then the beat itself
      if (i_frame_valid) begin
        assert (frame_high == expect_high_r);
        assert (frame_low == expect_low_r);
        assert (i_frame_tag == expect_tag_r);
      end

      // the history holds the last valid beat over any gap
      assert (i_history == last_r);
    end
  end

  // a frame whose history came before a gap, and one right after reset
  logic [1:0] idle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_r <= '0;
    end else if (entered) begin
      idle_r <= '0;
    end else if (idle_r != 2'd3) begin
      idle_r <= idle_r + 1'b1;
    end
  end

  always_comb begin
    if (!init_r && i_rst_n) begin
      cover (entered && idle_r == 2'd2 && last_r != '0 && beats_r == COUNT_W'(2));
      cover (i_frame_valid && frames_r == '0 && frame_high != '0);
    end
  end
`endif

`ifndef SYNTHESIS
  a_frame_per_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> i_frame_valid == $past(entered))
  else $error("frame valid differs from the beat valid of the cycle before");

  a_frame_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beats_r - frames_r == COUNT_W'(i_frame_valid))
  else $error("frames lost or duplicated against the beats that entered");

  a_frame_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) entered |=> frame_high == $past(
      beat_words
  ))
  else $error("second half of the frame is not the beat of the cycle before");

  a_frame_history :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) entered |=> frame_low == $past(
      last_words
  ))
  else $error("first half of the frame is not the previous valid beat");

  a_frame_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) entered |=> i_frame_tag == $past(i_tag))
  else $error("frame tag differs from the tag of its entry cycle");

  a_history_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) entered |=> i_history == $past(beat))
  else $error("history did not take the valid beat");

  a_history_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !entered |=> i_history == $past(
      i_history
  ))
  else $error("history changed in a gap");

  a_history_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> i_history == beat_t'(0))
  else $error("history not cleared by reset");
`endif

endmodule

bind nc_cd_frame nc_cd_frame_formal u_formal (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_valid      (i_valid),
    .i_x_smp_i    (i_x_smp_i),
    .i_x_smp_q    (i_x_smp_q),
    .i_y_smp_i    (i_y_smp_i),
    .i_y_smp_q    (i_y_smp_q),
    .i_tag        (i_tag),
    .i_frame_valid(o_valid),
    .i_frame_tag  (o_tag),
    .i_x_frame    (o_x_frame),
    .i_y_frame    (o_y_frame),
    .i_history    (beat_r)
);
