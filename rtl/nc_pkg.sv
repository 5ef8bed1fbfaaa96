package nc_pkg;

  // datapath size
`ifdef NC_LANES
  localparam int LANES = `NC_LANES;
`else
  localparam int LANES = 128;
`endif
  localparam int POLS = 2;
  localparam int PHASES = 32;
  localparam int N_MAX = 15;
  localparam int LANE_W = $clog2(LANES);
  localparam int HOLD_BEATS = (N_MAX + LANES - 1) / LANES;

  // number formats
  localparam int SYM_W = 9;
  localparam int ANGLE_W = 12;
  localparam int QUAD_ANGLE_W = ANGLE_W - 2;
  localparam int PIDX_W = 5;
  localparam int PHASE_STEP = (1 << QUAD_ANGLE_W) / PHASES;
  localparam int MAG_W = 10;
  localparam int METRIC_W = 12;
  localparam int SUM_W = METRIC_W + 5;
  localparam int WEIGHT_W = 14;
  localparam int WEIGHT_FRAC = 12;
  localparam int PROD_W = 2 * MAG_W;
  localparam int SLOPE_W = 16;
  localparam int SLOPE_FRAC = 20;
  localparam int EUCLID_GAIN = 632;
  localparam int EUCLID_SHIFT = 16;
  localparam int NCO_W = 24;
  localparam int ERR_W = 18;
  localparam int DEC_W = 8;
  localparam int EPOCH_W = 8;
  localparam int BEAT_W = 32;
  localparam int SLIP_CNT_W = LANE_W + 1;

  // constellation
  localparam int NUM_RINGS = 32;
  localparam int NUM_THR = NUM_RINGS - 1;
  localparam int RING_W = 5;
  localparam int PWL_SEGS = 8;
  localparam int CAND_SPAN = 2;
  localparam int CANDS = 2 * CAND_SPAN + 1;

  // cordic
  localparam int CORDIC_ITER = 12;
  localparam int CORDIC_FRAC = 2;
  localparam int CORDIC_W = 14;
  localparam int CORDIC_Z_W = 18;

  // rotator
  localparam int TRIG_W = 13;
  localparam int TRIG_FRAC = 11;

  // pipeline, cycles at 100% valid
  localparam int LAT_IN = 1;
  localparam int LAT_POLAR = 7;
  localparam int LAT_FOT = 2;
  localparam int LAT_METRIC = 12;
  localparam int LAT_WINDOW_CORE = 8;
  localparam int LAT_WINDOW = HOLD_BEATS + LAT_WINDOW_CORE;
  localparam int LAT_UNWRAP = 4;
  localparam int LAT_OUT = 8;
  localparam int LAT_OUT_REG = 1;
  localparam int LATENCY = LAT_IN + LAT_POLAR + LAT_FOT + LAT_METRIC + LAT_WINDOW
      + LAT_UNWRAP + LAT_OUT + LAT_OUT_REG;

  // tracker loop delay in beats
  localparam int D_LOOP = LAT_FOT + LAT_METRIC + LAT_WINDOW + LAT_UNWRAP + 3;

  // commit lead in cycles and beats
  localparam int COMMIT_LEAD = 4;

  typedef enum logic [1:0] {
    FMT_QPSK   = 2'd0,
    FMT_QAM16  = 2'd1,
    FMT_QAM64  = 2'd2,
    FMT_QAM256 = 2'd3
  } nc_format_e;

  typedef enum logic {
    METRIC_EUCLID = 1'b0,
    METRIC_PMAP   = 1'b1
  } nc_metric_e;

  typedef struct packed {
    nc_format_e fmt;
    nc_metric_e metric;
    logic [3:0] win_n;
    logic [2:0] metric_shift;
    logic [4:0] slip_thr;
    logic [MAG_W-1:0] level;
    logic fot_en;
    logic fot_hold;
    logic fot_clear;
    logic [2:0] fot_kp;
    logic [2:0] fot_ki;
    logic [NUM_THR-1:0][MAG_W-1:0] thr;
    logic [NUM_RINGS-1:0][MAG_W-1:0] radius;
    logic [PWL_SEGS-1:0][PROD_W-1:0] pwl_bp;
    logic [PWL_SEGS-1:0][SLOPE_W-1:0] pwl_slope;
    logic [PWL_SEGS-1:0][WEIGHT_W-1:0] pwl_icpt;
  } nc_bank_t;

  typedef struct packed {
    logic valid;
    logic bank;
    logic [EPOCH_W-1:0] epoch;
    logic first;
  } nc_tag_t;

  localparam nc_tag_t TAG_IDLE = '{valid: 1'b0, bank: 1'b0, epoch: '0, first: 1'b0};

  function automatic int ring_count(nc_format_e fmt);
    case (fmt)
      FMT_QPSK:  return 1;
      FMT_QAM16: return 3;
      FMT_QAM64: return 9;
      default:   return 32;
    endcase
  endfunction

  // reset bank: 16-QAM at the nominal input scale
  function automatic nc_bank_t bank_default();
    nc_bank_t bank;
    bank.fmt = FMT_QAM16;
    bank.metric = METRIC_EUCLID;
    bank.win_n = 4'd5;
    bank.metric_shift = 3'd4;
    bank.slip_thr = 5'd8;
    bank.level = MAG_W'(96);
    bank.fot_en = 1'b1;
    bank.fot_hold = 1'b0;
    bank.fot_clear = 1'b0;
    bank.fot_kp = 3'd1;
    bank.fot_ki = 3'd1;
    for (int i = 0; i < NUM_THR; i++) begin
      bank.thr[i] = '1;
    end
    bank.thr[0] = MAG_W'(181);
    bank.thr[1] = MAG_W'(293);
    for (int i = 0; i < NUM_RINGS; i++) begin
      bank.radius[i] = '0;
    end
    bank.radius[0] = MAG_W'(112);
    bank.radius[1] = MAG_W'(250);
    bank.radius[2] = MAG_W'(335);
    for (int s = 0; s < PWL_SEGS; s++) begin
      bank.pwl_bp[s] = PROD_W'(s << 17);
      bank.pwl_slope[s] = SLOPE_W'(10107);
      bank.pwl_icpt[s] = WEIGHT_W'((10107 * s + 4) >> 3);
    end
    return bank;
  endfunction

endpackage
