/* =============================================================================
 * dmg_regs.h : Deming-LDPC register offsets and fields
 * =============================================================================
 */

#ifndef DMG_REGS_H
#define DMG_REGS_H

/* -----------------------------------------------------------------------------
 * Offsets
 * -----------------------------------------------------------------------------
 */
#define DMG_ID                  0x000u
#define DMG_PARAM               0x004u
#define DMG_CTRL                0x008u
#define DMG_COMMAND             0x00Cu
#define DMG_STATUS              0x010u
#define DMG_IRQ_STATUS          0x014u
#define DMG_IRQ_ENABLE          0x018u
#define DMG_VERSION             0x01Cu
#define DMG_CFG_W               0x020u
#define DMG_CFG_I               0x024u
#define DMG_CFG_P               0x028u
#define DMG_CFG_L               0x02Cu
#define DMG_CFG_T               0x030u
#define DMG_CFG_J               0x034u
#define DMG_CFG_Z               0x038u
#define DMG_CFG_ES              0x03Cu
#define DMG_DEC_ACTIVE          0x040u
#define DMG_DEC_ACTIVE_L        0x044u
#define DMG_ENC_ACTIVE          0x048u
#define DMG_ENC_ACTIVE_L        0x04Cu
#define DMG_CAPABILITY          0x050u
#define DMG_CFG_PM              0x054u
#define DMG_DEC_ACTIVE_PM       0x058u
#define DMG_ENC_ACTIVE_PM       0x05Cu
#define DMG_CNT_POSITIONS       0x080u
#define DMG_CNT_CORRECTED       0x084u
#define DMG_CNT_UNSAT           0x088u
#define DMG_CNT_CADENCE         0x08Cu
#define DMG_CNT_RECON_DROP      0x090u
#define DMG_CNT_UNSAT_POS       0x094u
#define DMG_CNT_ENC_LATE        0x098u
#define DMG_CNT_ENC_LAST        0x09Cu
#define DMG_CNT_SKIP            0x0A0u
#define DMG_TABLE_BASE          0x100u

/* TABLE entry n = 8e + 2j + c holds S[e][j][c] */
#define DMG_TABLE_ENTRIES       32u
#define DMG_TABLE_INDEX(e, j, c) (8u * (unsigned)(e) + 2u * (unsigned)(j) + (unsigned)(c))
#define DMG_TABLE(e, j, c)      (DMG_TABLE_BASE + 4u * DMG_TABLE_INDEX(e, j, c))
#define DMG_TABLE_MASK(m)       ((unsigned)(m) - 1u)

/* -----------------------------------------------------------------------------
 * ID, VERSION, PARAM and CAPABILITY
 * -----------------------------------------------------------------------------
 */
#define DMG_ID_VALUE            0x444D4701u

#define DMG_VERSION_MINOR_SHIFT 0u
#define DMG_VERSION_MINOR_MASK  0x000000FFu
#define DMG_VERSION_MAJOR_SHIFT 8u
#define DMG_VERSION_MAJOR_MASK  0x0000FF00u
#define DMG_VERSION_VALUE       0x00000107u

#define DMG_PARAM_M_SHIFT       0u
#define DMG_PARAM_M_MASK        0x0000FFFFu
#define DMG_PARAM_D_SHIFT       16u
#define DMG_PARAM_D_MASK        0x000F0000u
/* PARAM keeps its 4-bit W_MAX field, which reads W_MAX mod 16 (0 when R = 2).
 * Read W_MAX from CAPABILITY. */
#define DMG_PARAM_W_MAX_SHIFT   20u
#define DMG_PARAM_W_MAX_MASK    0x00F00000u
#define DMG_PARAM_VARIANT_SHIFT 24u
#define DMG_PARAM_VARIANT_MASK  0x01000000u
#define DMG_PARAM_VARIANT_A     1u

/* Row processors R, largest window W_MAX = 8 R and circulant size M */
#define DMG_CAPABILITY_R_SHIFT     0u
#define DMG_CAPABILITY_R_MASK      0x0000000Fu
#define DMG_CAPABILITY_W_MAX_SHIFT 8u
#define DMG_CAPABILITY_W_MAX_MASK  0x00001F00u
#define DMG_CAPABILITY_M_SHIFT     16u
#define DMG_CAPABILITY_M_MASK      0xFFFF0000u

/* -----------------------------------------------------------------------------
 * CTRL and COMMAND
 * -----------------------------------------------------------------------------
 */
#define DMG_CTRL_DEC_EN_SHIFT   0u
#define DMG_CTRL_DEC_EN_MASK    0x00000001u
#define DMG_CTRL_ENC_EN_SHIFT   1u
#define DMG_CTRL_ENC_EN_MASK    0x00000002u
#define DMG_CTRL_SYNC_SET_SHIFT 2u
#define DMG_CTRL_SYNC_SET_MASK  0x00000004u

#define DMG_COMMAND_APPLY_DEC_SHIFT 0u
#define DMG_COMMAND_APPLY_DEC_MASK  0x00000001u
#define DMG_COMMAND_APPLY_ENC_SHIFT 1u
#define DMG_COMMAND_APPLY_ENC_MASK  0x00000002u

/* -----------------------------------------------------------------------------
 * STATUS and APPLY status codes
 * -----------------------------------------------------------------------------
 */
#define DMG_STATUS_DEC_CODE_SHIFT    0u
#define DMG_STATUS_DEC_CODE_MASK     0x0000000Fu
#define DMG_STATUS_ENC_CODE_SHIFT    4u
#define DMG_STATUS_ENC_CODE_MASK     0x000000F0u
#define DMG_STATUS_DEC_PENDING_SHIFT 8u
#define DMG_STATUS_DEC_PENDING_MASK  0x00000100u
#define DMG_STATUS_ENC_PENDING_SHIFT 9u
#define DMG_STATUS_ENC_PENDING_MASK  0x00000200u
#define DMG_STATUS_DEC_IDLE_SHIFT    10u
#define DMG_STATUS_DEC_IDLE_MASK     0x00000400u
#define DMG_STATUS_DEC_WAIT_SHIFT    11u
#define DMG_STATUS_DEC_WAIT_MASK     0x00000800u

#define DMG_CODE_OK             0u
#define DMG_CODE_W_RANGE        1u
#define DMG_CODE_I_RANGE        2u
#define DMG_CODE_P_RANGE        3u
#define DMG_CODE_L_RANGE        4u
#define DMG_CODE_T_RANGE        5u
#define DMG_CODE_FIT_SLOT       6u
#define DMG_CODE_FIT_WB         7u
#define DMG_CODE_J_RANGE        8u
#define DMG_CODE_Z_RANGE        9u
#define DMG_CODE_SHIFT_RANGE    10u
#define DMG_CODE_FIT_BEATS      11u
#define DMG_CODE_PUNCT_ALL      12u
#define DMG_CODE_NONE           15u

/* -----------------------------------------------------------------------------
 * IRQ_STATUS and IRQ_ENABLE
 * -----------------------------------------------------------------------------
 */
#define DMG_IRQ_REFUSED_SHIFT    0u
#define DMG_IRQ_REFUSED_MASK     0x00000001u
#define DMG_IRQ_CADENCE_SHIFT    1u
#define DMG_IRQ_CADENCE_MASK     0x00000002u
#define DMG_IRQ_RECON_DROP_SHIFT 2u
#define DMG_IRQ_RECON_DROP_MASK  0x00000004u
#define DMG_IRQ_UNSAT_SHIFT      3u
#define DMG_IRQ_UNSAT_MASK       0x00000008u
#define DMG_IRQ_ENC_ERR_SHIFT    4u
#define DMG_IRQ_ENC_ERR_MASK     0x00000010u
#define DMG_IRQ_DEC_TAKE_SHIFT   5u
#define DMG_IRQ_DEC_TAKE_MASK    0x00000020u
#define DMG_IRQ_ALL_MASK         0x0000003Fu

/* -----------------------------------------------------------------------------
 * Shadow set
 * -----------------------------------------------------------------------------
 */
#define DMG_CFG_W_SHIFT         0u
#define DMG_CFG_W_MASK          0x0000001Fu
#define DMG_CFG_I_SHIFT         0u
#define DMG_CFG_I_MASK          0x0000000Fu
#define DMG_CFG_P_SHIFT         0u
#define DMG_CFG_P_MASK          0x000000FFu
#define DMG_CFG_L_SHIFT         0u
#define DMG_CFG_L_MASK          0x000003FFu
#define DMG_CFG_T_SHIFT         0u
#define DMG_CFG_T_MASK          0x00000007u
#define DMG_CFG_J_SHIFT         0u
#define DMG_CFG_J_MASK          0x00000007u
#define DMG_CFG_Z_SHIFT         0u
#define DMG_CFG_Z_MASK(m)       ((2u * (unsigned)(m)) - 1u)
#define DMG_CFG_ES_SHIFT        0u
#define DMG_CFG_ES_MASK         0x00000001u
/* PM[q] in byte q, bit n set when parity beat n is not sent */
#define DMG_CFG_PM_SHIFT(q)     (8u * (unsigned)(q))
#define DMG_CFG_PM_MASK(q)      (0xFFu << DMG_CFG_PM_SHIFT(q))
#define DMG_CFG_PM_PHASES       4u

#define DMG_CFG_W_RESET         8u
#define DMG_CFG_I_RESET         2u
#define DMG_CFG_P_RESET         16u
#define DMG_CFG_L_RESET         64u
#define DMG_CFG_T_RESET         3u
#define DMG_CFG_J_RESET         4u
#define DMG_CFG_Z_RESET(m)      ((unsigned)(m))
#define DMG_CFG_ES_RESET        0u
#define DMG_CFG_PM_RESET        0u

/* Z = Q M/4 with Q = 1 to 4, and a position takes 4Q line beats */
#define DMG_Z_OF(q, m)          ((unsigned)(q) * ((unsigned)(m) / 4u))
#define DMG_Q_OF(z, m)          (4u * (unsigned)(z) / (unsigned)(m))
#define DMG_LINE_BEATS(z, m)    (4u * DMG_Q_OF(z, m))
/* Parity beats of a position, 2Q, and the mask bits that the rules read */
#define DMG_PARITY_BEATS(z, m)  (2u * DMG_Q_OF(z, m))
#define DMG_PM_USED(z, m)       ((1u << DMG_PARITY_BEATS(z, m)) - 1u)
#define DMG_P_MIN               8u

/* -----------------------------------------------------------------------------
 * Applied sets
 * -----------------------------------------------------------------------------
 */
/* W[3:0] in bits 3:0 and W[4] in bit 11 */
#define DMG_ACTIVE_W_SHIFT      0u
#define DMG_ACTIVE_W_MASK       0x0000000Fu
#define DMG_ACTIVE_W4_SHIFT     11u
#define DMG_ACTIVE_W4_MASK      0x00000800u
#define DMG_ACTIVE_W(v)         ((((unsigned)(v) & DMG_ACTIVE_W_MASK) >> DMG_ACTIVE_W_SHIFT) | \
                                 ((((unsigned)(v) & DMG_ACTIVE_W4_MASK) >> DMG_ACTIVE_W4_SHIFT) << 4))
#define DMG_ACTIVE_I_SHIFT      4u
#define DMG_ACTIVE_I_MASK       0x000000F0u
#define DMG_ACTIVE_T_SHIFT      8u
#define DMG_ACTIVE_T_MASK       0x00000700u
#define DMG_ACTIVE_J_SHIFT      12u
#define DMG_ACTIVE_J_MASK       0x00007000u
#define DMG_ACTIVE_ES_SHIFT     15u
#define DMG_ACTIVE_ES_MASK      0x00008000u
#define DMG_ACTIVE_P_SHIFT      16u
#define DMG_ACTIVE_P_MASK       0x00FF0000u
#define DMG_ACTIVE_L_SHIFT      0u
#define DMG_ACTIVE_L_MASK       0x000003FFu
#define DMG_ACTIVE_Z_SHIFT      16u
#define DMG_ACTIVE_Z_MASK(m)    (DMG_CFG_Z_MASK(m) << DMG_ACTIVE_Z_SHIFT)
/* DEC_ACTIVE_PM and ENC_ACTIVE_PM use the DMG_CFG_PM fields */

/* -----------------------------------------------------------------------------
 * Encoder, variant A
 * -----------------------------------------------------------------------------
 */
/* ENC_ACTIVE and ENC_ACTIVE_L use the DMG_ACTIVE fields */
/* Information beats of a position, Q, at most 4 */
#define DMG_ENC_BEATS_PER_POSITION(z, m) DMG_Q_OF(z, m)
#define DMG_ENC_LATE_PER_CUTOFF    4u
#define DMG_ENC_BUFFER_BEATS       8u

/* Empty encoder slots before the first frame after reset, and after a frame
 * whose set changes W or P, the same in every build */
#define DMG_ENC_RESET_GAP_SLOTS    83u
#define DMG_ENC_CHANGE_GAP_SLOTS   19u

#endif /* DMG_REGS_H */
