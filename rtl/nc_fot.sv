module nc_fot
  import nc_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  nc_bank_t    [      1:0]              i_bank,
    input  nc_tag_t                              i_tag,
    input  logic        [LANES-1:0][  MAG_W-1:0] i_mag,
    input  logic        [LANES-1:0][ANGLE_W-1:0] i_angle,
    input  logic                                 i_err_valid,
    input  logic signed [ERR_W-1:0]              i_err,
    output nc_tag_t                              o_tag,
    output logic        [LANES-1:0][  MAG_W-1:0] o_mag,
    output logic        [LANES-1:0][ANGLE_W-1:0] o_angle,
    output logic        [NCO_W-1:0]              o_ph,
    output logic        [NCO_W-1:0]              o_nco_freq,
    output logic        [NCO_W-1:0]              o_freq_status
);

  localparam int BANKS = 2;
  localparam int ERR_SCALE = 12 - LANE_W;
  localparam int SCALED_W = (ERR_W + ERR_SCALE > NCO_W) ? ERR_W + ERR_SCALE : NCO_W;
  localparam int KP_BASE = 5;
  localparam int KI_BASE = KP_BASE + 7;
  localparam int KI_OFFSET_W = 4;
  localparam int WARM_BEATS = D_LOOP + 1;
  localparam int BEAT_CNT_W = $clog2(WARM_BEATS + 1);
  localparam int QUEUE_CNT_W = $clog2(D_LOOP + 1);
  localparam int FRAC_W = NCO_W - ANGLE_W;
  localparam logic [FRAC_W-1:0] ROUND_FILL = FRAC_W'((1 << (FRAC_W - 1)) - 1);

  typedef logic [NCO_W-1:0] nco_t;

  if ((1 << LANE_W) != LANES || ERR_SCALE < 0) begin : g_check_lanes
    $error("nc_fot: LANES must be a power of two no larger than 4096");
  end

  if (LAT_FOT != 2) begin : g_check_latency
    $error("nc_fot: the pipeline has two stages");
  end

  // bank copies
  logic        [      BANKS-1:0]                  clear_r;
  logic        [      BANKS-1:0]                  update_r;
  logic        [      BANKS-1:0][            2:0] kp_r;
  logic        [      BANKS-1:0][KI_OFFSET_W-1:0] ki_r;

  // error queue, head at entry 0
  logic signed [      ERR_W-1:0]                  queue_r       [D_LOOP];
  logic        [QUEUE_CNT_W-1:0]                  count_r;
  logic                                           push;
  logic                                           pop;
  logic signed [      ERR_W-1:0]                  head_err;
  logic signed [   SCALED_W-1:0]                  head_scaled;
  logic                                           head_negative;
  logic        [   SCALED_W-1:0]                  head_abs;
  logic        [   SCALED_W-1:0]                  magnitude_p   [ BANKS];
  logic        [   SCALED_W-1:0]                  magnitude_i   [ BANKS];
  nco_t                                           step_p        [ BANKS];
  nco_t                                           step_i        [ BANKS];
  nco_t                                           step_f_r      [ BANKS];
  nco_t                                           step_i_r      [ BANKS];
  logic                                           step_valid_r;

  // loop state
  logic        [ BEAT_CNT_W-1:0]                  beat_count_r;
  logic                                           warm;
  nco_t                                           ph_r;
  nco_t                                           freq_r;
  nco_t                                           integ_r;
  nco_t                                           freq_sum;
  nco_t                                           freq_carry;
  logic                                           beat_clear;
  logic                                           beat_update;

  // beat pipeline
  nc_tag_t                                        tag_r;
  logic        [      LANES-1:0][      MAG_W-1:0] mag_r;
  logic        [      LANES-1:0][    ANGLE_W-1:0] angle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_r <= '0;
      update_r <= '0;
      kp_r <= '0;
      ki_r <= '0;
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        clear_r[bank] <= i_bank[bank].fot_clear;
        update_r[bank] <= i_bank[bank].fot_en && !i_bank[bank].fot_hold;
        kp_r[bank] <= i_bank[bank].fot_kp;
        ki_r[bank] <= KI_OFFSET_W'(i_bank[bank].fot_kp) + KI_OFFSET_W'(i_bank[bank].fot_ki);
      end
    end
  end

  // beat index up to the first beat that takes an update
  assign warm = (beat_count_r == BEAT_CNT_W'(WARM_BEATS));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_count_r <= '0;
    end else if (i_tag.valid && !warm) begin
      beat_count_r <= beat_count_r + 1'b1;
    end
  end

  // error queue
  // Every beat from WARM_BEATS on consumes one error, also when the loop is cleared or held.
  assign push = i_err_valid;
  assign pop  = i_tag.valid && warm;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_r + QUEUE_CNT_W'(push) - QUEUE_CNT_W'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < D_LOOP; entry++) begin
      if (push && QUEUE_CNT_W'(entry) == count_r - QUEUE_CNT_W'(pop)) begin
        queue_r[entry] <= i_err;
      end else if (pop && entry < D_LOOP - 1) begin
        queue_r[entry] <= queue_r[entry+1];
      end
    end
  end

  // loop steps of the next head, for both banks
  // Both banks are prepared so the select by the tag is the only logic ahead of the loop adder.
  assign head_err = pop ? queue_r[1] : queue_r[0];
  assign head_scaled = SCALED_W'(head_err) <<< ERR_SCALE;

  // round to nearest, halves away from zero
  // A plain arithmetic shift rounds towards minus infinity and biases the integrator.
  assign head_negative = head_scaled[SCALED_W-1];
  assign head_abs = head_negative ? -head_scaled : head_scaled;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      magnitude_p[bank] = ((head_abs >> (KP_BASE - 1 + int'(kp_r[bank]))) + 1'b1) >> 1;
      magnitude_i[bank] = ((head_abs >> (KI_BASE - 1 + int'(ki_r[bank]))) + 1'b1) >> 1;
      step_p[bank] = head_negative ? -nco_t'(magnitude_p[bank]) : nco_t'(magnitude_p[bank]);
      step_i[bank] = head_negative ? -nco_t'(magnitude_i[bank]) : nco_t'(magnitude_i[bank]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int bank = 0; bank < BANKS; bank++) begin
      step_f_r[bank] <= step_p[bank] + step_i[bank];
      step_i_r[bank] <= step_i[bank];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_valid_r <= 1'b0;
    end else begin
      step_valid_r <= pop ? (count_r > QUEUE_CNT_W'(1)) : (count_r > '0);
    end
  end

  // frequency and phase update
  assign beat_clear  = clear_r[i_tag.bank];
  assign beat_update = update_r[i_tag.bank] && warm;

  // carry-save form of F + I + step, to keep the loop to one adder
  always_comb begin
    freq_sum = freq_r ^ integ_r ^ step_f_r[i_tag.bank];
    freq_carry = ((freq_r & integ_r) | (freq_r & step_f_r[i_tag.bank])
                  | (integ_r & step_f_r[i_tag.bank])) << 1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ph_r <= '0;
      freq_r <= '0;
      integ_r <= '0;
    end else if (i_tag.valid) begin
      ph_r <= ph_r + (freq_r << LANE_W);
      if (beat_clear) begin
        freq_r  <= '0;
        integ_r <= '0;
      end else if (beat_update) begin
        freq_r  <= freq_sum + freq_carry;
        integ_r <= integ_r + step_i_r[i_tag.bank];
      end
    end
  end

  // stage 1
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_r <= TAG_IDLE;
    end else begin
      tag_r <= i_tag;
    end
  end

  always_ff @(posedge i_clk) begin
    mag_r   <= i_mag;
    angle_r <= i_angle;
  end

  // stage 2: NCO derotation
  // The rounded NCO angle is taken off as the top bits of {angle, 0x7ff} - PH - j*F,
  // which keeps the rounding and the subtraction in one adder tree per lane.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    localparam nco_t LANE_INDEX = nco_t'(lane);

    nco_t lane_freq;

    assign lane_freq = freq_r * LANE_INDEX;
    always_ff @(posedge i_clk) begin
      o_angle[lane] <= ANGLE_W'(({angle_r[lane], ROUND_FILL} - ph_r - lane_freq) >> FRAC_W);
    end
  end

  always_ff @(posedge i_clk) begin
    o_mag      <= mag_r;
    o_ph       <= ph_r;
    o_nco_freq <= freq_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_tag <= TAG_IDLE;
    end else begin
      o_tag <= tag_r;
    end
  end

  assign o_freq_status = freq_r;

  // queue bounds and head freshness
  property p_queue_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n) push && !pop |-> count_r < QUEUE_CNT_W'(D_LOOP);
  endproperty
  a_queue_no_overflow :
  assert property (p_queue_no_overflow)
  else $error("tracker error queue overflow");

  property p_queue_no_underflow;
    @(posedge i_clk) disable iff (!i_rst_n) pop |-> count_r != '0;
  endproperty
  a_queue_no_underflow :
  assert property (p_queue_no_underflow)
  else $error("tracker error queue underflow");

  property p_step_ready;
    @(posedge i_clk) disable iff (!i_rst_n) pop |-> step_valid_r;
  endproperty
  a_step_ready :
  assert property (p_step_ready)
  else $error("tracker error reached the queue head too late for its beat");

  // fixed latency
  property p_tag_latency;
    @(posedge i_clk) disable iff (!i_rst_n) 1'b1 |-> ##LAT_FOT o_tag == $past(
        i_tag, LAT_FOT
    );
  endproperty
  a_tag_latency :
  assert property (p_tag_latency)
  else $error("tag does not pass nc_fot in LAT_FOT cycles");

endmodule
