package nc_cd_csr_pkg;

  import nc_cd_pkg::*;

  localparam int ADDR_W = 12;
  localparam int DATA_W = 32;
  localparam int STRB_W = DATA_W / 8;
  localparam int COEF_INDEX_W = CD_BIN_W;

  localparam logic [DATA_W-1:0] ID_VALUE = 32'h4E43_4344;
  localparam logic [DATA_W-1:0] VERSION_VALUE = 32'h0001_0000;

  // register offsets
  localparam logic [ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [ADDR_W-1:0] ADDR_VERSION = 12'h004;
  localparam logic [ADDR_W-1:0] ADDR_CTRL = 12'h008;
  localparam logic [ADDR_W-1:0] ADDR_COMMIT = 12'h010;
  localparam logic [ADDR_W-1:0] ADDR_STATUS = 12'h020;
  localparam logic [ADDR_W-1:0] ADDR_ERRORS = 12'h024;
  localparam logic [ADDR_W-1:0] ADDR_BEAT_COUNT = 12'h030;
  localparam logic [ADDR_W-1:0] ADDR_COMMIT_COUNT = 12'h040;
  localparam logic [ADDR_W-1:0] ADDR_REFUSE_COUNT = 12'h044;
  localparam logic [ADDR_W-1:0] ADDR_SAT_COUNT = 12'h050;
  localparam logic [ADDR_W-1:0] ADDR_COEF = 12'h800;

  // saturation counters in the order pol * CD_PLACES + place
  localparam int SAT_COUNTERS = CD_POLS * CD_PLACES;
  localparam int SAT_INDEX_W = $clog2(SAT_COUNTERS);
  localparam logic [ADDR_W-1:0] ADDR_SAT_COUNT_END = ADDR_SAT_COUNT + ADDR_W'(4 * SAT_COUNTERS);

  // field positions
  localparam int CTRL_CLEAR = 0;
  localparam int COMMIT_GO = 0;
  localparam int STATUS_ACTIVE_BANK = 0;
  localparam int STATUS_HOLDING = 1;
  localparam int STATUS_EPOCH = 8;
  localparam int ERRORS_REFUSED = 0;
  localparam int ERRORS_SAT = 4;
  localparam int ERRORS_W = ERRORS_SAT + SAT_COUNTERS;
  localparam int COEF_I = 0;
  localparam int COEF_Q = 16;
  localparam cd_coef_part_t COEF_UNITY = cd_coef_part_t'(1 << CD_COEF_FRAC);

  typedef enum logic [3:0] {
    REG_NONE,
    REG_ID,
    REG_VERSION,
    REG_CTRL,
    REG_COMMIT,
    REG_STATUS,
    REG_ERRORS,
    REG_BEAT_COUNT,
    REG_COMMIT_COUNT,
    REG_REFUSE_COUNT,
    REG_SAT_COUNT,
    REG_COEF
  } cd_reg_e;

  typedef struct packed {
    cd_reg_e id;
    logic [COEF_INDEX_W-1:0] index;
  } cd_reg_sel_t;

  // index of the coefficient or of the saturation counter
  function automatic cd_reg_sel_t reg_decode(logic [ADDR_W-1:0] addr);
    cd_reg_sel_t sel;
    logic [SAT_INDEX_W-1:0] sat_index;
    sat_index = SAT_INDEX_W'((addr - ADDR_SAT_COUNT) >> 2);
    sel.id = REG_NONE;
    sel.index = addr[COEF_INDEX_W+1:2];
    if (addr[1:0] == 2'b00) begin
      case (addr)
        ADDR_ID: sel.id = REG_ID;
        ADDR_VERSION: sel.id = REG_VERSION;
        ADDR_CTRL: sel.id = REG_CTRL;
        ADDR_COMMIT: sel.id = REG_COMMIT;
        ADDR_STATUS: sel.id = REG_STATUS;
        ADDR_ERRORS: sel.id = REG_ERRORS;
        ADDR_BEAT_COUNT: sel.id = REG_BEAT_COUNT;
        ADDR_COMMIT_COUNT: sel.id = REG_COMMIT_COUNT;
        ADDR_REFUSE_COUNT: sel.id = REG_REFUSE_COUNT;
        default: begin
          if (addr >= ADDR_SAT_COUNT && addr < ADDR_SAT_COUNT_END) begin
            sel.id = REG_SAT_COUNT;
            sel.index = COEF_INDEX_W'(sat_index);
          end else if (addr[ADDR_W-1:COEF_INDEX_W+2] == ADDR_COEF[ADDR_W-1:COEF_INDEX_W+2]) begin
            sel.id = REG_COEF;
          end
        end
      endcase
    end
    return sel;
  endfunction

  function automatic logic reg_read_only(cd_reg_e id);
    case (id)
      REG_ID, REG_VERSION, REG_STATUS, REG_BEAT_COUNT, REG_COMMIT_COUNT, REG_REFUSE_COUNT,
          REG_SAT_COUNT:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // coefficient register as it reads back, fields without sign extension
  function automatic logic [DATA_W-1:0] coef_word(cd_coef_t coef);
    logic [DATA_W-1:0] word;
    word = '0;
    word[COEF_I+:CD_COEF_W] = coef.re;
    word[COEF_Q+:CD_COEF_W] = coef.im;
    return word;
  endfunction

  // a field bit takes the write data where the strobe of its byte is high
  function automatic cd_coef_t coef_write(cd_coef_t coef, logic [DATA_W-1:0] word,
                                          logic [STRB_W-1:0] strobe);
    cd_coef_t next;
    next = coef;
    for (int i = 0; i < CD_COEF_W; i++) begin
      if (strobe[(COEF_I+i)/8]) begin
        next.re[i] = word[COEF_I+i];
      end
      if (strobe[(COEF_Q+i)/8]) begin
        next.im[i] = word[COEF_Q+i];
      end
    end
    return next;
  endfunction

  // the pure delay of CD_REF_DELAY samples, 256 * (-j)^k
  function automatic cd_coef_set_t coef_reset();
    cd_coef_set_t set;
    for (int k = 0; k < CD_FFT_N; k++) begin
      case (k % 4)
        0: set[k] = '{re: COEF_UNITY, im: '0};
        1: set[k] = '{re: '0, im: -COEF_UNITY};
        2: set[k] = '{re: -COEF_UNITY, im: '0};
        default: set[k] = '{re: '0, im: COEF_UNITY};
      endcase
    end
    return set;
  endfunction

endpackage
