package nc_eq_pkg;

  // datapath size
`ifdef NC_LANES
  localparam int EQ_LANES = `NC_LANES;
`else
  localparam int EQ_LANES = 128;
`endif
  localparam int EQ_SAMPLES = 2 * EQ_LANES;
  localparam int EQ_POLS = 2;
  localparam int EQ_TAPS = 15;
  localparam int EQ_CENTRE = 7;
  localparam int EQ_FILTERS = 4;
  localparam int EQ_HIST = EQ_TAPS - 2;
  localparam int EQ_GROUP_LANES = (EQ_LANES < 16) ? EQ_LANES : 16;
  localparam int EQ_GROUPS = EQ_LANES / EQ_GROUP_LANES;

  // adaptation and carrier search lanes
  localparam int ADAPT_LANES = (EQ_LANES < 16) ? EQ_LANES : 16;
  localparam int ADAPT_FIRST = (EQ_LANES - ADAPT_LANES) / 2;
  localparam int ADAPT_LAST = ADAPT_FIRST + ADAPT_LANES - 1;
  localparam int CAR_N_MAX = 7;
  localparam int CAR_PHASES = 32;
  localparam int SEARCH_FIRST = (ADAPT_FIRST > CAR_N_MAX) ? ADAPT_FIRST - CAR_N_MAX : 0;
  localparam int SEARCH_LAST =
      (ADAPT_LAST + CAR_N_MAX < EQ_LANES) ? ADAPT_LAST + CAR_N_MAX : EQ_LANES - 1;
  localparam int SEARCH_LANES = SEARCH_LAST - SEARCH_FIRST + 1;
  localparam int SEARCH_CENTRE = EQ_LANES / 2;

  // input window of the adaptation lanes, history included
  localparam int WIN_FIRST = 2 * ADAPT_FIRST - EQ_HIST;
  localparam int WIN_SAMPLES = 2 * ADAPT_LANES + EQ_HIST;

  // number formats
  localparam int SYM_W = 9;
  localparam int TAP_W = 10;
  localparam int TAP_FRAC = 8;
  localparam int ACC_W = 24;
  localparam int ACC_SHIFT = ACC_W - TAP_W;
  localparam int ACC_MAX = (1 << (ACC_W - 1)) - 1;
  localparam int FIR_PROD_W = SYM_W + TAP_W + 1;
  localparam int FIR_SUM_W = FIR_PROD_W + 4;
  localparam int ERR_W = 12;
  localparam int DD_FRAC = 4;
  localparam int DD_W = 18;
  localparam int GRAD_W = ERR_W + SYM_W + 5;
  localparam int SHIFT_W = 5;
  localparam int GRID_W = 8;
  localparam int R2_W = 18;
  localparam int POW2_W = 2 * SYM_W;
  localparam int LOS_W = 24;
  localparam int EPM_W = 28;

  // carrier search
  localparam int ANGLE_W = 12;
  localparam int FREQ_W = 16;
  localparam int FREQ_ANGLE_SHIFT = 6;
  localparam int TRIG_W = 13;
  localparam int TRIG_FRAC = 11;
  localparam int ROT_FRAC = 2;
  localparam int METRIC_W = 12;
  localparam int CAR_SUM_W = METRIC_W + 4;
  localparam int PIDX_W = 5;
  localparam int PHASE_STEP = (1 << (ANGLE_W - 2)) / CAR_PHASES;
  localparam int REL_W = 6;

  // frequency estimate
  localparam int DIFF_W = 2 * SYM_W + 1;
  localparam int ZSH_W = 4;
  localparam int Z1_W = 13;
  localparam int Z2_SHIFT = 10;
  localparam int Z2_W = 17;
  localparam int Z4_SHIFT = 10;
  localparam int Z4_W = 22;
  localparam int FSUM_W = Z4_W + 5;
  localparam int FAVG_W = 4;
  localparam int FACC_W = FSUM_W + (1 << FAVG_W) - 1;
  localparam int FMEAN_W = FSUM_W + 1;
  localparam int FCORDIC_ITER = 16;

  // rings of the formats, in units of the squared grid step
  localparam int NUM_RINGS = 32;
  localparam int RING_W = 5;
  localparam int RING_Q_W = 9;
  localparam int RING_SCALE_W = RING_Q_W + 2 * GRID_W;

  // pipeline, in cycles after the cycle in which a beat enters
  localparam int EQ_LAT_FIR = 8;
  localparam int EQ_LATENCY = EQ_LAT_FIR;
  localparam int EQ_LAT_ERR = 27;
  localparam int EQ_LAT_SEARCH = 23;
  localparam int EQ_LAT_GRAD = 4;
  localparam int EQ_LAT_STEP = 1;
  localparam int EQ_COPY_DEPTH = 2;
  localparam int EQ_TAP_READ = 1 - EQ_COPY_DEPTH;
  localparam int EQ_TAP_WRITE = EQ_LAT_FIR + EQ_LAT_ERR + EQ_LAT_GRAD + EQ_LAT_STEP;
  localparam int EQ_D_ADAPT = EQ_TAP_WRITE - EQ_TAP_READ + 1;
  localparam int EQ_FREQ_READ = EQ_LAT_FIR;
  localparam int EQ_FREQ_WRITE = EQ_LAT_FIR + 38;
  localparam int EQ_CMD_DELAY = 1;
  localparam int EQ_COMMIT_HOLD = (EQ_FREQ_WRITE > EQ_TAP_WRITE) ? EQ_FREQ_WRITE : EQ_TAP_WRITE;
  localparam int EQ_DELAY_DEPTH = 64;

  typedef enum logic [1:0] {
    MODE_CMA = 2'd0,
    MODE_RDE = 2'd1,
    MODE_DD  = 2'd2
  } eq_mode_e;

  typedef enum logic [1:0] {
    FMT_QPSK   = 2'd0,
    FMT_QAM16  = 2'd1,
    FMT_QAM64  = 2'd2,
    FMT_QAM256 = 2'd3
  } eq_format_e;

  typedef enum logic [2:0] {
    CMD_NONE    = 3'd0,
    CMD_LOAD    = 3'd1,
    CMD_CAPTURE = 3'd2,
    CMD_CENTRE  = 3'd3,
    CMD_ORTHO   = 3'd4
  } eq_cmd_e;

  // filter index: output polarization times two plus input polarization
  localparam int F_XX = 0;
  localparam int F_XY = 1;
  localparam int F_YX = 2;
  localparam int F_YY = 3;

  typedef struct packed {
    eq_mode_e mode;
    eq_format_e fmt;
    logic freeze;
    logic [2:0] car_n;
    logic [GRID_W-1:0] grid;
    logic [R2_W-1:0] r2;
    logic [SHIFT_W-1:0] mu_cma;
    logic [SHIFT_W-1:0] mu_rde;
    logic [SHIFT_W-1:0] mu_dd;
    logic [SHIFT_W-1:0] leak;
    logic [SHIFT_W-1:0] errsh_cma;
    logic [SHIFT_W-1:0] errsh_rde;
    logic [SHIFT_W-1:0] errsh_dd;
    logic [FAVG_W-1:0] favg;
    logic [ZSH_W-1:0] zsh;
    logic fhold;
    logic [LOS_W-1:0] los_thr;
  } eq_bank_t;

  typedef logic signed [SYM_W-1:0] sym_t;
  typedef logic signed [TAP_W-1:0] tap_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [ERR_W-1:0] err_t;
  typedef logic signed [GRAD_W-1:0] grad_t;

  typedef struct packed {
    tap_t re;
    tap_t im;
  } ctap_t;

  typedef struct packed {
    acc_t re;
    acc_t im;
  } cacc_t;

  typedef struct packed {
    err_t re;
    err_t im;
  } cerr_t;

  typedef struct packed {
    grad_t re;
    grad_t im;
  } cgrad_t;

  typedef struct packed {
    sym_t re;
    sym_t im;
  } csym_t;

  typedef ctap_t [EQ_FILTERS-1:0][EQ_TAPS-1:0] tap_set_t;
  typedef cacc_t [EQ_FILTERS-1:0][EQ_TAPS-1:0] acc_set_t;
  typedef cgrad_t [EQ_FILTERS-1:0][EQ_TAPS-1:0] grad_set_t;

  // squared ring radii, (2m+1)^2 + (2n+1)^2, ascending
  localparam int RINGS_QPSK = 1;
  localparam int RINGS_QAM16 = 3;
  localparam int RINGS_QAM64 = 9;
  localparam int RINGS_QAM256 = 32;
  localparam logic [NUM_RINGS-1:0][RING_Q_W-1:0] RING_Q_QAM64 = {
    RING_Q_W'(0), RING_Q_W'(0), RING_Q_W'(0), RING_Q_W'(0), RING_Q_W'(0), RING_Q_W'(0),
    RING_Q_W'(0), RING_Q_W'(0), RING_Q_W'(0), RING_Q_W'(0), RING_Q_W'(0), RING_Q_W'(0),
    RING_Q_W'(0), RING_Q_W'(0), RING_Q_W'(0), RING_Q_W'(0), RING_Q_W'(0), RING_Q_W'(0),
    RING_Q_W'(0), RING_Q_W'(0), RING_Q_W'(0), RING_Q_W'(0), RING_Q_W'(0),
    RING_Q_W'(98), RING_Q_W'(74), RING_Q_W'(58), RING_Q_W'(50), RING_Q_W'(34),
    RING_Q_W'(26), RING_Q_W'(18), RING_Q_W'(10), RING_Q_W'(2)
  };
  localparam logic [NUM_RINGS-1:0][RING_Q_W-1:0] RING_Q_QAM256 = {
    RING_Q_W'(450), RING_Q_W'(394), RING_Q_W'(346), RING_Q_W'(338), RING_Q_W'(306),
    RING_Q_W'(290), RING_Q_W'(274), RING_Q_W'(250), RING_Q_W'(242), RING_Q_W'(234),
    RING_Q_W'(226), RING_Q_W'(218), RING_Q_W'(202), RING_Q_W'(194), RING_Q_W'(178),
    RING_Q_W'(170), RING_Q_W'(162), RING_Q_W'(146), RING_Q_W'(130), RING_Q_W'(122),
    RING_Q_W'(106), RING_Q_W'(98), RING_Q_W'(90), RING_Q_W'(82), RING_Q_W'(74),
    RING_Q_W'(58), RING_Q_W'(50), RING_Q_W'(34), RING_Q_W'(26), RING_Q_W'(18),
    RING_Q_W'(10), RING_Q_W'(2)
  };

  function automatic int ring_count(eq_format_e fmt);
    case (fmt)
      FMT_QPSK:  return RINGS_QPSK;
      FMT_QAM16: return RINGS_QAM16;
      FMT_QAM64: return RINGS_QAM64;
      default:   return RINGS_QAM256;
    endcase
  endfunction

  function automatic logic [RING_Q_W-1:0] ring_q(eq_format_e fmt, int ring);
    case (fmt)
      FMT_QPSK:  return RING_Q_W'(2);
      FMT_QAM16: return RING_Q_W'(2 + 8 * ring);
      FMT_QAM64: return RING_Q_QAM64[ring];
      default:   return RING_Q_QAM256[ring];
    endcase
  endfunction

  // decision levels per axis and sign
  function automatic int half_levels(eq_format_e fmt);
    case (fmt)
      FMT_QPSK:  return 1;
      FMT_QAM16: return 2;
      FMT_QAM64: return 4;
      default:   return 8;
    endcase
  endfunction

  // reset bank: CMA, 16-QAM at the nominal scale
  localparam int GRID_DEFAULT = 48;
  localparam int R2_DEFAULT = 30413;

  function automatic eq_bank_t bank_default();
    eq_bank_t bank;
    bank.mode = MODE_CMA;
    bank.fmt = FMT_QAM16;
    bank.freeze = 1'b0;
    bank.car_n = 3'd5;
    bank.grid = GRID_W'(GRID_DEFAULT);
    bank.r2 = R2_W'(R2_DEFAULT);
    bank.mu_cma = SHIFT_W'(6);
    bank.mu_rde = SHIFT_W'(6);
    bank.mu_dd = SHIFT_W'(8);
    bank.leak = SHIFT_W'(0);
    bank.errsh_cma = SHIFT_W'(12);
    bank.errsh_rde = SHIFT_W'(12);
    bank.errsh_dd = SHIFT_W'(0);
    bank.favg = FAVG_W'(8);
    bank.zsh = ZSH_W'(5);
    bank.fhold = 1'b0;
    bank.los_thr = LOS_W'(1024);
    return bank;
  endfunction

  // centre spike: 1.0 on the centre tap of the direct filters
  function automatic acc_set_t centre_spike();
    acc_set_t taps;
    for (int f = 0; f < EQ_FILTERS; f++) begin
      for (int n = 0; n < EQ_TAPS; n++) begin
        taps[f][n].re = '0;
        taps[f][n].im = '0;
      end
    end
    taps[F_XX][EQ_CENTRE].re = acc_t'(1 << (TAP_FRAC + ACC_SHIFT));
    taps[F_YY][EQ_CENTRE].re = acc_t'(1 << (TAP_FRAC + ACC_SHIFT));
    return taps;
  endfunction

endpackage
