/* =============================================================================
 * pz_regs.h : Penzance-TPC register offsets, fields and reset values
 * =============================================================================
 */

#ifndef PZ_REGS_H
#define PZ_REGS_H

/* ===========================================================================
 * Offsets
 * ===========================================================================
 */

#define PZ_ID_OFFSET            0x000u
#define PZ_CTRL_OFFSET          0x004u
#define PZ_STATUS_OFFSET        0x008u
#define PZ_IRQ_STATUS_OFFSET    0x00Cu
#define PZ_IRQ_ENABLE_OFFSET    0x010u
#define PZ_CODE_OFFSET          0x014u
#define PZ_DECODE_OFFSET        0x018u
#define PZ_TOTAL_OFFSET         0x01Cu
#define PZ_ENC_CODE_OFFSET      0x020u  /* link build only */
#define PZ_HI_OFFSET(i)         (0x040u + 4u * (unsigned)(i))
#define PZ_BLOCKS_OFFSET        0x080u
#define PZ_ABORTS_OFFSET        0x084u
#define PZ_OVERRUNS_OFFSET      0x088u
#define PZ_DISCARDS_OFFSET      0x08Cu
#define PZ_FAILS_OFFSET         0x090u
#define PZ_ENC_BLOCKS_OFFSET    0x094u  /* link build only */
#define PZ_ENC_DISCARDS_OFFSET  0x098u  /* link build only */
#define PZ_ABORT_TAG_LO_OFFSET  0x0A0u
#define PZ_ABORT_TAG_HI_OFFSET  0x0A4u
#define PZ_LATENCY_OFFSET       0x0B0u
#define PZ_ACTIVE_TOTAL_OFFSET  0x0B4u
#define PZ_COMB_HELD_OFFSET     0x0C0u
#define PZ_COMB_RELEASE_OFFSET  0x0C4u
#define PZ_COMB_MISSES_OFFSET   0x0C8u
#define PZ_NOT_KEPT_OFFSET      0x0CCu
#define PZ_ET_BLOCKS_OFFSET     0x0D0u  /* terminal build only */
#define PZ_ET_BYPASSES_OFFSET   0x0D4u  /* terminal build only */

#define PZ_HI_COUNT             16u

/* ===========================================================================
 * Fields
 * ===========================================================================
 */

/* ID */
#define PZ_ID_VERSION_SHIFT     0u
#define PZ_ID_VERSION_MASK      0x0000FFFFu
#define PZ_ID_BUILD_SHIFT       16u
#define PZ_ID_BUILD_MASK        0xFFFF0000u
#define PZ_BUILD_LINK           1u
#define PZ_BUILD_TERMINAL       2u

/* CTRL, write 1 to act */
#define PZ_CTRL_COMMIT          0x00000001u
#define PZ_CTRL_ENC_COMMIT      0x00000002u

/* STATUS */
#define PZ_STATUS_COMMIT_PENDING      0x00000001u
#define PZ_STATUS_ENC_COMMIT_PENDING  0x00000002u
#define PZ_STATUS_CONST_DELAY         0x00000004u
#define PZ_STATUS_ENC_ERROR           0x00000008u
#define PZ_STATUS_CFG_INDEX_SHIFT     8u
#define PZ_STATUS_CFG_INDEX_MASK      0x0000FF00u

/* IRQ_STATUS and IRQ_ENABLE */
#define PZ_IRQ_ABORT            0x00000001u
#define PZ_IRQ_OVERRUN          0x00000002u
#define PZ_IRQ_CFG_ERROR        0x00000004u
#define PZ_IRQ_DISCARD          0x00000008u
#define PZ_IRQ_FAIL             0x00000010u
#define PZ_IRQ_COMMIT_APPLIED   0x00000020u
#define PZ_IRQ_ENC_DONE         0x00000040u
#define PZ_IRQ_ENC_ERROR        0x00000080u
#define PZ_IRQ_ENC_DISCARD      0x00000100u
#define PZ_IRQ_COMB_MISSED      0x00000200u
#define PZ_IRQ_NOT_KEPT         0x00000400u
#define PZ_IRQ_ALL_LINK         0x000007FFu
#define PZ_IRQ_ALL_TERMINAL     0x0000063Fu

/* CODE and ENC_CODE, each code field {t - 1, m - 5} */
#define PZ_CODE_ROW_SHIFT       0u
#define PZ_CODE_ROW_MASK        0x00000007u
#define PZ_CODE_S2_SHIFT        8u
#define PZ_CODE_S2_MASK         0x0000FF00u
#define PZ_CODE_COL_SHIFT       16u
#define PZ_CODE_COL_MASK        0x00070000u
#define PZ_CODE_S1_SHIFT        24u
#define PZ_CODE_S1_MASK         0xFF000000u

/* component code values; the link build holds those with n <= 128 */
#define PZ_CODE_32_26           0u
#define PZ_CODE_64_57           1u
#define PZ_CODE_128_120         2u
#define PZ_CODE_256_247         3u
#define PZ_CODE_32_21           4u
#define PZ_CODE_64_51           5u
#define PZ_CODE_128_113         6u
#define PZ_CODE_256_239         7u
#define PZ_CODE_T2              0x4u

/* DECODE */
#define PZ_DECODE_PATTERNS_SHIFT    0u
#define PZ_DECODE_PATTERNS_MASK     0x00000003u
#define PZ_DECODE_RULE_SHIFT        4u
#define PZ_DECODE_RULE_MASK         0x00000010u
#define PZ_DECODE_COMB_RULE_SHIFT   5u
#define PZ_DECODE_COMB_RULE_MASK    0x00000020u
#define PZ_DECODE_ITERATIONS_SHIFT  8u
#define PZ_DECODE_ITERATIONS_MASK   0x00000F00u
#define PZ_DECODE_CONST_DELAY_SHIFT 16u
#define PZ_DECODE_CONST_DELAY_MASK  0x00010000u
#define PZ_DECODE_ET_ENABLE_SHIFT   20u     /* terminal build only */
#define PZ_DECODE_ET_ENABLE_MASK    0x00100000u
#define PZ_DECODE_ET_MIN_SHIFT      24u     /* terminal build only */
#define PZ_DECODE_ET_MIN_MASK       0x0F000000u

#define PZ_PATTERNS_4           0u
#define PZ_PATTERNS_8           1u
#define PZ_PATTERNS_16          2u
#define PZ_RULE_COMPETITOR      0u
#define PZ_RULE_SIMPLIFIED      1u
#define PZ_COMB_RULE_SUM        0u
#define PZ_COMB_RULE_MEAN       1u

/* TOTAL, LATENCY and ACTIVE_TOTAL */
#define PZ_TOTAL_SHIFT          0u
#define PZ_TOTAL_MASK           0x000FFFFFu

/* HI0 to HI15 */
#define PZ_HI_ALPHA_SHIFT       0u
#define PZ_HI_ALPHA_MASK        0x0000001Fu
#define PZ_HI_BETA_SHIFT        8u
#define PZ_HI_BETA_MASK         0x00003F00u
#define PZ_HI_GAMMA_SHIFT       16u
#define PZ_HI_GAMMA_MASK        0x003F0000u

/* COMB_HELD and COMB_RELEASE, bit b for buffer b */
#define PZ_COMB_BUFFER(b)       (1u << (unsigned)(b))
#define PZ_COMB_BUFFERS_LINK    8u
#define PZ_COMB_BUFFERS_TERM    4u

/* ===========================================================================
 * Output stream fields
 * ===========================================================================
 */

/* status word, m_axis_tuser[31:0] of a frame's first beat */
#define PZ_STATUS_WORD_PASS             0x00000001u
#define PZ_STATUS_WORD_CORRECTED_SHIFT  1u
#define PZ_STATUS_WORD_CORRECTED_MASK   0x0003FFFEu
#define PZ_STATUS_WORD_COMB_SHIFT       18u
#define PZ_STATUS_WORD_COMB_MASK        0x000C0000u
#define PZ_STATUS_WORD_KEPT             0x00100000u
#define PZ_STATUS_WORD_KEPT_INDEX_SHIFT 21u
#define PZ_STATUS_WORD_KEPT_INDEX_MASK  0x00E00000u
#define PZ_STATUS_WORD_CFG_INDEX_SHIFT  24u
#define PZ_STATUS_WORD_CFG_INDEX_MASK   0xFF000000u

/* iterations run, m_axis_tuser[100:97] of a frame's first beat, and the
 * truncated flag, m_axis_tuser[96] of a cut frame's last beat */
#define PZ_M_USER_ITERATIONS_SHIFT  97u
#define PZ_M_USER_ITERATIONS_BITS   4u
#define PZ_M_USER_TRUNCATED_BIT     96u
#define PZ_LINK_ITERATIONS          4u

/* combining outcome in the status word */
#define PZ_COMB_NONE            0u
#define PZ_COMB_COMBINED        1u
#define PZ_COMB_MISSED          2u
#define PZ_COMB_REFUSED         3u

/* s_axis_tuser of a start-of-block beat, bit positions */
#define PZ_S_USER_START_BIT     0u
#define PZ_S_USER_TAG_SHIFT     1u
#define PZ_S_USER_KEEP_BIT      65u
#define PZ_S_USER_COMBINE_BIT   66u
#define PZ_S_USER_INDEX_SHIFT   67u
#define PZ_S_USER_INDEX_BITS    3u

/* m_axis_tsoft (link build): field i is the soft value of m_axis_tdata bit
 * i, 7-bit two's complement from -63 to +63, positive for a decision 0 */
#define PZ_SOFT_FIELD_BITS      7u
#define PZ_SOFT_FIELD_SHIFT(i)  (PZ_SOFT_FIELD_BITS * (unsigned)(i))
#define PZ_SOFT_FIELD_MASK      0x7Fu
#define PZ_SOFT_MAX             63

/* ===========================================================================
 * Build constants
 * ===========================================================================
 */

/* L_LINK of the shipped link build (N_MAX = 128) and of reduced link tops,
 * whose TOTAL, LATENCY and ACTIVE_TOTAL reset to their own figure */
#define PZ_LINK_LATENCY         4622u
#define PZ_LINK_LATENCY_N64     1434u
#define PZ_LINK_LATENCY_N32     602u
#define PZ_LINK_PAD_MAX         1024u
#define PZ_TERM_PAD_MAX         65536u
#define PZ_TERM_ITERATIONS_MAX  8u

/* L_TERM = PZ_TERM_LATENCY_BASE + (2I - 1)*K*T + L_OUT_T, cycles, at
 * N_MAX = 256 */
#define PZ_TERM_LATENCY_BASE    2108u

/* a COMMIT after a change of a checked field completes no earlier than this
 * many rising edges after that write (terminal build) */
#define PZ_TERM_COMMIT_SETTLE   8u

/* ===========================================================================
 * Reset values
 * ===========================================================================
 */

#define PZ_ID_LINK_RESET        0x00010004u
#define PZ_ID_TERMINAL_RESET    0x00020004u
#define PZ_CTRL_RESET           0x00000000u
#define PZ_STATUS_RESET         0x00000000u
#define PZ_IRQ_STATUS_RESET     0x00000000u
#define PZ_IRQ_ENABLE_RESET     0x00000000u
#define PZ_CODE_RESET           0x00000000u
#define PZ_DECODE_RESET         0x00000402u
#define PZ_DECODE_TERMINAL_RESET 0x01000402u
#define PZ_TOTAL_RESET          PZ_LINK_LATENCY
#define PZ_ENC_CODE_RESET       0x00000000u
#define PZ_COUNTER_RESET        0x00000000u
#define PZ_ABORT_TAG_RESET      0x00000000u
#define PZ_LATENCY_LINK_RESET   PZ_LINK_LATENCY
#define PZ_ACTIVE_TOTAL_RESET   PZ_LINK_LATENCY
#define PZ_COMB_HELD_RESET      0x00000000u

/* terminal LATENCY and ACTIVE_TOTAL: L_TERM of (32,26)^2 at 4 iterations */
#define PZ_LATENCY_TERMINAL_RESET(out_lat)  (PZ_TERM_LATENCY_BASE + 672u + (out_lat))

#define PZ_HI0_RESET            0x001E0A00u
#define PZ_HI1_RESET            0x001E0F04u
#define PZ_HI2_15_RESET         0x001E1208u

#endif /* PZ_REGS_H */
