#ifndef NC_CD_REGS_H
#define NC_CD_REGS_H

/* byte offsets from the block base, 32-bit registers */

/* identification */
#define NC_CD_ID_OFFSET 0x000u
#define NC_CD_ID_VALUE 0x4E434344u
#define NC_CD_VERSION_OFFSET 0x004u
#define NC_CD_VERSION_VALUE 0x00010000u

/* control */
#define NC_CD_CTRL_OFFSET 0x008u
#define NC_CD_CTRL_CLEAR_SHIFT 0u
#define NC_CD_CTRL_CLEAR_MASK 0x00000001u

#define NC_CD_COMMIT_OFFSET 0x010u
#define NC_CD_COMMIT_GO_SHIFT 0u
#define NC_CD_COMMIT_GO_MASK 0x00000001u

/* status */
#define NC_CD_STATUS_OFFSET 0x020u
#define NC_CD_STATUS_ACTIVE_BANK_SHIFT 0u
#define NC_CD_STATUS_ACTIVE_BANK_MASK 0x00000001u
#define NC_CD_STATUS_HOLDING_SHIFT 1u
#define NC_CD_STATUS_HOLDING_MASK 0x00000002u
#define NC_CD_STATUS_EPOCH_SHIFT 8u
#define NC_CD_STATUS_EPOCH_MASK 0x0000FF00u

#define NC_CD_ERRORS_OFFSET 0x024u
#define NC_CD_ERRORS_REFUSED_SHIFT 0u
#define NC_CD_ERRORS_REFUSED_MASK 0x00000001u
#define NC_CD_ERRORS_FWD_SAT_X_SHIFT 4u
#define NC_CD_ERRORS_FWD_SAT_X_MASK 0x00000010u
#define NC_CD_ERRORS_MUL_SAT_X_SHIFT 5u
#define NC_CD_ERRORS_MUL_SAT_X_MASK 0x00000020u
#define NC_CD_ERRORS_INV_SAT_X_SHIFT 6u
#define NC_CD_ERRORS_INV_SAT_X_MASK 0x00000040u
#define NC_CD_ERRORS_OUT_SAT_X_SHIFT 7u
#define NC_CD_ERRORS_OUT_SAT_X_MASK 0x00000080u
#define NC_CD_ERRORS_FWD_SAT_Y_SHIFT 8u
#define NC_CD_ERRORS_FWD_SAT_Y_MASK 0x00000100u
#define NC_CD_ERRORS_MUL_SAT_Y_SHIFT 9u
#define NC_CD_ERRORS_MUL_SAT_Y_MASK 0x00000200u
#define NC_CD_ERRORS_INV_SAT_Y_SHIFT 10u
#define NC_CD_ERRORS_INV_SAT_Y_MASK 0x00000400u
#define NC_CD_ERRORS_OUT_SAT_Y_SHIFT 11u
#define NC_CD_ERRORS_OUT_SAT_Y_MASK 0x00000800u

/* saturation places and polarizations */
#define NC_CD_POL_X 0u
#define NC_CD_POL_Y 1u
#define NC_CD_PLACE_FWD 0u
#define NC_CD_PLACE_MUL 1u
#define NC_CD_PLACE_INV 2u
#define NC_CD_PLACE_OUT 3u
#define NC_CD_ERRORS_SAT_MASK(pol, place) (1u << (4u + 4u * (pol) + (place)))

/* counters */
#define NC_CD_BEAT_COUNT_OFFSET 0x030u
#define NC_CD_COMMIT_COUNT_OFFSET 0x040u
#define NC_CD_REFUSE_COUNT_OFFSET 0x044u

#define NC_CD_SAT_COUNT_FWD_X_OFFSET 0x050u
#define NC_CD_SAT_COUNT_MUL_X_OFFSET 0x054u
#define NC_CD_SAT_COUNT_INV_X_OFFSET 0x058u
#define NC_CD_SAT_COUNT_OUT_X_OFFSET 0x05Cu
#define NC_CD_SAT_COUNT_FWD_Y_OFFSET 0x060u
#define NC_CD_SAT_COUNT_MUL_Y_OFFSET 0x064u
#define NC_CD_SAT_COUNT_INV_Y_OFFSET 0x068u
#define NC_CD_SAT_COUNT_OUT_Y_OFFSET 0x06Cu
#define NC_CD_SAT_COUNT_OFFSET(pol, place) (0x050u + 16u * (pol) + 4u * (place))

/* staging coefficients, 512 at 128 lanes and 32 at 8 lanes */
#ifndef NC_CD_COEF_COUNT
#define NC_CD_COEF_COUNT 512u
#endif
#define NC_CD_COEF_BASE 0x800u
#define NC_CD_COEF_OFFSET(k) (0x800u + 4u * (unsigned)(k))
#define NC_CD_COEF_I_SHIFT 0u
#define NC_CD_COEF_I_MASK 0x000003FFu
#define NC_CD_COEF_Q_SHIFT 16u
#define NC_CD_COEF_Q_MASK 0x03FF0000u
#define NC_CD_COEF_UNITY 256

#define NC_CD_COEF_WORD(i, q)                                      \
  ((((unsigned)(i) << NC_CD_COEF_I_SHIFT) & NC_CD_COEF_I_MASK) |   \
   (((unsigned)(q) << NC_CD_COEF_Q_SHIFT) & NC_CD_COEF_Q_MASK))

/* reset value of COEF[k], the pure delay 256 * (-j)^k */
#define NC_CD_COEF_RESET_0 0x00000100u
#define NC_CD_COEF_RESET_1 0x03000000u
#define NC_CD_COEF_RESET_2 0x00000300u
#define NC_CD_COEF_RESET_3 0x01000000u
#define NC_CD_COEF_RESET(k)                            \
  (((unsigned)(k) & 3u) == 0u   ? NC_CD_COEF_RESET_0 \
   : ((unsigned)(k) & 3u) == 1u ? NC_CD_COEF_RESET_1 \
   : ((unsigned)(k) & 3u) == 2u ? NC_CD_COEF_RESET_2 \
                                : NC_CD_COEF_RESET_3)

#endif
