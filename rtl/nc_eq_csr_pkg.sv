package nc_eq_csr_pkg;

  import nc_eq_pkg::*;

  localparam int ADDR_W = 12;
  localparam int DATA_W = 32;
  localparam int STRB_W = DATA_W / 8;
  localparam int INDEX_W = 7;
  localparam int TAP_WORDS = 2 * EQ_FILTERS * EQ_TAPS;
  localparam int TAP_WORDS_PAD = 1 << INDEX_W;

  localparam logic [DATA_W-1:0] ID_VALUE = 32'h4E43_4551;
  localparam logic [DATA_W-1:0] VERSION_VALUE = 32'h0001_0000;

  // register offsets
  localparam logic [ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [ADDR_W-1:0] ADDR_VERSION = 12'h004;
  localparam logic [ADDR_W-1:0] ADDR_CTRL = 12'h008;
  localparam logic [ADDR_W-1:0] ADDR_COMMIT = 12'h010;
  localparam logic [ADDR_W-1:0] ADDR_TAP_CMD = 12'h014;
  localparam logic [ADDR_W-1:0] ADDR_STATUS = 12'h020;
  localparam logic [ADDR_W-1:0] ADDR_ERRORS = 12'h024;
  localparam logic [ADDR_W-1:0] ADDR_BEAT_COUNT = 12'h030;
  localparam logic [ADDR_W-1:0] ADDR_SAT_COUNT_X = 12'h034;
  localparam logic [ADDR_W-1:0] ADDR_SAT_COUNT_Y = 12'h038;
  localparam logic [ADDR_W-1:0] ADDR_ACC_SAT_COUNT = 12'h03C;
  localparam logic [ADDR_W-1:0] ADDR_COMMIT_COUNT = 12'h040;
  localparam logic [ADDR_W-1:0] ADDR_REFUSE_COUNT = 12'h044;
  localparam logic [ADDR_W-1:0] ADDR_EPM_X = 12'h048;
  localparam logic [ADDR_W-1:0] ADDR_EPM_Y = 12'h04C;
  localparam logic [ADDR_W-1:0] ADDR_FREQ_X = 12'h050;
  localparam logic [ADDR_W-1:0] ADDR_FREQ_Y = 12'h054;
  localparam logic [ADDR_W-1:0] ADDR_MODE = 12'h100;
  localparam logic [ADDR_W-1:0] ADDR_GRID = 12'h104;
  localparam logic [ADDR_W-1:0] ADDR_R2 = 12'h108;
  localparam logic [ADDR_W-1:0] ADDR_MU = 12'h10C;
  localparam logic [ADDR_W-1:0] ADDR_ERRSH = 12'h110;
  localparam logic [ADDR_W-1:0] ADDR_FREQ_CTRL = 12'h114;
  localparam logic [ADDR_W-1:0] ADDR_LOS_THR = 12'h118;
  localparam logic [ADDR_W-1:0] ADDR_TAP_STAGE = 12'h200;
  localparam logic [ADDR_W-1:0] ADDR_TAP_SNAP = 12'h400;

  // field positions
  localparam int CTRL_CLEAR = 0;
  localparam int COMMIT_GO = 0;
  localparam int TAP_CMD_CMD = 0;
  localparam int TAP_CMD_W = 3;
  localparam int STATUS_ACTIVE_BANK = 0;
  localparam int STATUS_HOLDING = 1;
  localparam int STATUS_LOS_X = 4;
  localparam int STATUS_LOS_Y = 5;
  localparam int ERRORS_W = 3;
  localparam int ERRORS_REFUSED = 0;
  localparam int ERRORS_ACC_SAT = 1;
  localparam int ERRORS_OUT_SAT = 2;
  localparam int MODE_MODE = 0;
  localparam int MODE_FORMAT = 4;
  localparam int MODE_FREEZE = 8;
  localparam int MODE_CAR_N = 16;
  localparam int CAR_N_W = 3;
  localparam int MU_CMA = 0;
  localparam int MU_RDE = 8;
  localparam int MU_DD = 16;
  localparam int MU_LEAK = 24;
  localparam int ERRSH_CMA = 0;
  localparam int ERRSH_RDE = 8;
  localparam int ERRSH_DD = 16;
  localparam int FREQ_CTRL_FAVG = 0;
  localparam int FREQ_CTRL_ZSH = 4;
  localparam int FREQ_CTRL_FHOLD = 8;

  // MODE = 3 has no meaning and is refused
  localparam logic [1:0] MODE_RESERVED = 2'd3;

  typedef enum logic [4:0] {
    REG_NONE,
    REG_ID,
    REG_VERSION,
    REG_CTRL,
    REG_COMMIT,
    REG_TAP_CMD,
    REG_STATUS,
    REG_ERRORS,
    REG_BEAT_COUNT,
    REG_SAT_COUNT_X,
    REG_SAT_COUNT_Y,
    REG_ACC_SAT_COUNT,
    REG_COMMIT_COUNT,
    REG_REFUSE_COUNT,
    REG_EPM_X,
    REG_EPM_Y,
    REG_FREQ_X,
    REG_FREQ_Y,
    REG_MODE,
    REG_GRID,
    REG_R2,
    REG_MU,
    REG_ERRSH,
    REG_FREQ_CTRL,
    REG_LOS_THR,
    REG_TAP_STAGE,
    REG_TAP_SNAP
  } eq_reg_e;

  typedef struct packed {
    eq_reg_e id;
    logic [INDEX_W-1:0] index;
  } eq_reg_sel_t;

  function automatic eq_reg_sel_t reg_decode(logic [ADDR_W-1:0] addr);
    eq_reg_sel_t sel;
    sel.id = REG_NONE;
    sel.index = addr[INDEX_W+1:2];
    if (addr[1:0] == 2'b00) begin
      case (addr)
        ADDR_ID: sel.id = REG_ID;
        ADDR_VERSION: sel.id = REG_VERSION;
        ADDR_CTRL: sel.id = REG_CTRL;
        ADDR_COMMIT: sel.id = REG_COMMIT;
        ADDR_TAP_CMD: sel.id = REG_TAP_CMD;
        ADDR_STATUS: sel.id = REG_STATUS;
        ADDR_ERRORS: sel.id = REG_ERRORS;
        ADDR_BEAT_COUNT: sel.id = REG_BEAT_COUNT;
        ADDR_SAT_COUNT_X: sel.id = REG_SAT_COUNT_X;
        ADDR_SAT_COUNT_Y: sel.id = REG_SAT_COUNT_Y;
        ADDR_ACC_SAT_COUNT: sel.id = REG_ACC_SAT_COUNT;
        ADDR_COMMIT_COUNT: sel.id = REG_COMMIT_COUNT;
        ADDR_REFUSE_COUNT: sel.id = REG_REFUSE_COUNT;
        ADDR_EPM_X: sel.id = REG_EPM_X;
        ADDR_EPM_Y: sel.id = REG_EPM_Y;
        ADDR_FREQ_X: sel.id = REG_FREQ_X;
        ADDR_FREQ_Y: sel.id = REG_FREQ_Y;
        ADDR_MODE: sel.id = REG_MODE;
        ADDR_GRID: sel.id = REG_GRID;
        ADDR_R2: sel.id = REG_R2;
        ADDR_MU: sel.id = REG_MU;
        ADDR_ERRSH: sel.id = REG_ERRSH;
        ADDR_FREQ_CTRL: sel.id = REG_FREQ_CTRL;
        ADDR_LOS_THR: sel.id = REG_LOS_THR;
        default: begin
          if (sel.index < INDEX_W'(TAP_WORDS)) begin
            if (addr[ADDR_W-1:INDEX_W+2] == ADDR_TAP_STAGE[ADDR_W-1:INDEX_W+2]) begin
              sel.id = REG_TAP_STAGE;
            end else if (addr[ADDR_W-1:INDEX_W+2] == ADDR_TAP_SNAP[ADDR_W-1:INDEX_W+2]) begin
              sel.id = REG_TAP_SNAP;
            end
          end
        end
      endcase
    end
    return sel;
  endfunction

  function automatic logic reg_read_only(eq_reg_e id);
    case (id)
      REG_ID, REG_VERSION, REG_STATUS, REG_BEAT_COUNT, REG_SAT_COUNT_X, REG_SAT_COUNT_Y,
          REG_ACC_SAT_COUNT, REG_COMMIT_COUNT, REG_REFUSE_COUNT, REG_EPM_X, REG_EPM_Y,
          REG_TAP_SNAP:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic [DATA_W-1:0] byte_mask(logic [STRB_W-1:0] strobe);
    logic [DATA_W-1:0] mask;
    for (int i = 0; i < STRB_W; i++) begin
      mask[8*i+:8] = {8{strobe[i]}};
    end
    return mask;
  endfunction

  // staging word of a setting register, as it reads back
  function automatic logic [DATA_W-1:0] staging_word(eq_reg_e id, eq_bank_t bank);
    logic [DATA_W-1:0] word;
    word = '0;
    case (id)
      REG_MODE: begin
        word[MODE_MODE+:2] = bank.mode;
        word[MODE_FORMAT+:2] = bank.fmt;
        word[MODE_FREEZE] = bank.freeze;
        word[MODE_CAR_N+:CAR_N_W] = bank.car_n;
      end
      REG_GRID: word[GRID_W-1:0] = bank.grid;
      REG_R2: word[R2_W-1:0] = bank.r2;
      REG_MU: begin
        word[MU_CMA+:SHIFT_W]  = bank.mu_cma;
        word[MU_RDE+:SHIFT_W]  = bank.mu_rde;
        word[MU_DD+:SHIFT_W]   = bank.mu_dd;
        word[MU_LEAK+:SHIFT_W] = bank.leak;
      end
      REG_ERRSH: begin
        word[ERRSH_CMA+:SHIFT_W] = bank.errsh_cma;
        word[ERRSH_RDE+:SHIFT_W] = bank.errsh_rde;
        word[ERRSH_DD+:SHIFT_W]  = bank.errsh_dd;
      end
      REG_FREQ_CTRL: begin
        word[FREQ_CTRL_FAVG+:FAVG_W] = bank.favg;
        word[FREQ_CTRL_ZSH+:ZSH_W] = bank.zsh;
        word[FREQ_CTRL_FHOLD] = bank.fhold;
      end
      REG_LOS_THR: word[LOS_W-1:0] = bank.los_thr;
      default: word = '0;
    endcase
    return word;
  endfunction

  // staging after a write of word under the strobes, fields of other registers kept
  function automatic eq_bank_t staging_write(eq_reg_e id, eq_bank_t bank, logic [DATA_W-1:0] word,
                                             logic [STRB_W-1:0] strobe);
    logic [DATA_W-1:0] mask;
    logic [DATA_W-1:0] merged;
    eq_bank_t next;
    mask   = byte_mask(strobe);
    merged = (staging_word(id, bank) & ~mask) | (word & mask);
    next   = bank;
    case (id)
      REG_MODE: begin
        next.mode = eq_mode_e'(merged[MODE_MODE+:2]);
        next.fmt = eq_format_e'(merged[MODE_FORMAT+:2]);
        next.freeze = merged[MODE_FREEZE];
        next.car_n = merged[MODE_CAR_N+:CAR_N_W];
      end
      REG_GRID: next.grid = merged[GRID_W-1:0];
      REG_R2: next.r2 = merged[R2_W-1:0];
      REG_MU: begin
        next.mu_cma = merged[MU_CMA+:SHIFT_W];
        next.mu_rde = merged[MU_RDE+:SHIFT_W];
        next.mu_dd  = merged[MU_DD+:SHIFT_W];
        next.leak   = merged[MU_LEAK+:SHIFT_W];
      end
      REG_ERRSH: begin
        next.errsh_cma = merged[ERRSH_CMA+:SHIFT_W];
        next.errsh_rde = merged[ERRSH_RDE+:SHIFT_W];
        next.errsh_dd  = merged[ERRSH_DD+:SHIFT_W];
      end
      REG_FREQ_CTRL: begin
        next.favg  = merged[FREQ_CTRL_FAVG+:FAVG_W];
        next.zsh   = merged[FREQ_CTRL_ZSH+:ZSH_W];
        next.fhold = merged[FREQ_CTRL_FHOLD];
      end
      REG_LOS_THR: next.los_thr = merged[LOS_W-1:0];
      default: ;
    endcase
    return next;
  endfunction

endpackage
