/* ============================================================================
 * ino_rxd_regs.h : Inowroclaw-RXD register map and record layout
 * ============================================================================
 */

#ifndef INO_RXD_REGS_H
#define INO_RXD_REGS_H

#include <stdint.h>

/* ============================================================================
 * Register offsets (bytes)
 * ============================================================================
 */
#define INO_ID                  0x0000u
#define INO_BUILD0              0x0004u
#define INO_BUILD1              0x0008u
#define INO_SLOT_CYCLES         0x000Cu
#define INO_REC_BASE            0x0010u
#define INO_LINE_MIN            0x0014u
#define INO_BUILD2              0x0018u
#define INO_CTRL                0x0020u
#define INO_CMD                 0x0024u
#define INO_STATUS              0x0028u
#define INO_SAT_LEVEL           0x0030u
#define INO_FLAG_THR_LO         0x0034u
#define INO_FLAG_THR_HI         0x0038u
#define INO_EXCL_THR_LO         0x003Cu
#define INO_EXCL_THR_HI         0x0040u
#define INO_LOAD_SHIFT          0x0044u
#define INO_MIN_COUNT           0x0048u
#define INO_RING_BASE           0x0050u
#define INO_RING_SIZE           0x0054u
#define INO_RING_HEAD           0x0058u
#define INO_RING_TAIL           0x005Cu
#define INO_IRQ_STATUS          0x0060u
#define INO_IRQ_ENABLE          0x0064u

/* Counters */
#define INO_LINES_ACCEPTED      0x0070u
#define INO_LINES_SHORT         0x0074u
#define INO_LINES_LONG          0x0078u
#define INO_LINES_OVERRUN       0x007Cu
#define INO_LINES_TABLE_ERR     0x0080u
#define INO_REC_DROP_FULL       0x0084u
#define INO_REC_DROP_UNCORR     0x0088u
#define INO_RECORDS             0x008Cu
#define INO_PIVOT_FAILS         0x0090u
#define INO_BUSY_CYCLES         0x0094u
#define INO_LINE_PERIOD         0x0098u
#define INO_FACT_ABORTS         0x009Cu
#define INO_LOW_COUNTS          0x00A0u
#define INO_FACT_RUNS           0x00A4u
#define INO_RANGE_FAILS         0x00A8u
#define INO_FACT_DISCARDS       0x00ACu
#define INO_FACT_STOPS          0x00B0u
#define INO_FACT_ABANDONS       0x00B4u
#define INO_FACT_STARTS         0x00B8u
#define INO_FACT_STATUS         0x00BCu

/* Error log */
#define INO_ERR(m)              (0x0100u + 16u * (uint32_t)(m))
#define INO_ERR_CORRECTED       0x0u
#define INO_ERR_UNCORR          0x4u
#define INO_ERR_NOT_WRITTEN     0x8u
#define INO_LOG_STATUS          0x0200u
#define INO_LOG(i)              (0x0240u + 8u * (uint32_t)(i))
#define INO_LOG_ENTRY           0x0u
#define INO_LOG_ADDR            0x4u
#define INO_LOG_ENTRIES         16u

/* Windows */
#define INO_W_EXP               0x0400u
#define INO_UPLOAD_SEG          0x0404u
#define INO_SEG_STATUS(g)       (0x0500u + 4u * (uint32_t)(g))
#define INO_BANDMAP(b)          (0x1000u + 4u * (uint32_t)(b))
#define INO_MASK(w)             (0x1400u + 4u * (uint32_t)(w))
#define INO_RING_DIAG(e)        (0x2000u + 4u * (uint32_t)(e))
#define INO_MU(b)               (0x4000u + 4u * (uint32_t)(b))
#define INO_W(e)                (0x8000u + 4u * (uint32_t)(e))

/* Ring diagnostic window */
#define INO_RING_DIAG_COUNT(e)        (0x2040u + 4u * (uint32_t)(e))
#define INO_RING_DIAG_SEL             0x2100u
#define INO_RING_DIAG_STATUS          0x2104u
#define INO_RING_DIAG_WORD(i)         (0x2108u + 4u * (uint32_t)(i))
#define INO_RING_DIAG_DEAD(e)         (0x2180u + 4u * (uint32_t)(e))
#define INO_RING_DIAG_SEG_COUNT(e, g) (0x2400u + 32u * (uint32_t)(e) + 4u * (uint32_t)(g))

/* Matched filter, mapped when BUILD2.TARGETS is not 0: target k < TARGETS,
 * band b < DET_BANDS = d, outcome counter c of target k */
#define INO_SIG_STATUS                 0x0600u
#define INO_TARGET_EN                  0x0604u
#define INO_MF_THRESHOLD(k)            (0x0620u + 4u * (uint32_t)(k))
#define INO_MF_EXCL_THRESHOLD(k)       (0x0640u + 4u * (uint32_t)(k))
#define INO_MF_COUNT(k, c)             (0x0680u + 16u * (uint32_t)(k) + 4u * (uint32_t)(c))
#define INO_MF_NOT_ENABLED(k)          (0x0680u + 16u * (uint32_t)(k))
#define INO_MF_LOW_Q(k)                (0x0684u + 16u * (uint32_t)(k))
#define INO_MF_RANGE(k)                (0x0688u + 16u * (uint32_t)(k))
#define INO_MF_SIG_UNCORR(k)           (0x068Cu + 16u * (uint32_t)(k))
#define INO_SIG(k, b, d)               (0x3800u + 4u * ((uint32_t)(k) * (uint32_t)(d) + (uint32_t)(b)))

#define INO_SEGMENTS_MAX        8u
#define INO_TARGETS_MAX         8u

#define INO_ID_VALUE            0x494E5244u

/* ============================================================================
 * Register fields (mask, shift)
 * ============================================================================
 */
#define INO_FIELD(value, name)  (((uint32_t)(value) & name##_MASK) >> name##_SHIFT)

/* BUILD0 */
#define INO_BUILD0_DET_BANDS_MASK      0x000000FFu
#define INO_BUILD0_DET_BANDS_SHIFT     0u
#define INO_BUILD0_LANES_MASK          0x00000F00u
#define INO_BUILD0_LANES_SHIFT         8u
#define INO_BUILD0_BLOCK_LINES_MASK    0x0001F000u
#define INO_BUILD0_BLOCK_LINES_SHIFT   12u
#define INO_BUILD0_WINDOW_BLOCKS_MASK  0x001E0000u
#define INO_BUILD0_WINDOW_BLOCKS_SHIFT 17u

/* BUILD1 */
#define INO_BUILD1_PIXELS_MASK         0x00000FFFu
#define INO_BUILD1_PIXELS_SHIFT        0u
#define INO_BUILD1_IN_BANDS_MASK       0x01FF0000u
#define INO_BUILD1_IN_BANDS_SHIFT      16u

/* BUILD2 */
#define INO_BUILD2_SEGMENTS_MASK       0x0000000Fu
#define INO_BUILD2_SEGMENTS_SHIFT      0u
#define INO_BUILD2_RUNS_PER_LINE_MASK  0x000000F0u
#define INO_BUILD2_RUNS_PER_LINE_SHIFT 4u
#define INO_BUILD2_TARGETS_MASK        0x00000F00u
#define INO_BUILD2_TARGETS_SHIFT       8u

/* CTRL */
#define INO_CTRL_ENABLE                (1u << 0)
#define INO_CTRL_HOST_MODE             (1u << 1)
#define INO_CTRL_SEGMENTED             (1u << 2)
#define INO_CTRL_DETECT_MASK           0x00000018u
#define INO_CTRL_DETECT_SHIFT          3u
#define INO_DETECT_RX                  0u
#define INO_DETECT_MF                  1u
#define INO_DETECT_RX_MF               2u

/* CMD, write 1 to pulse */
#define INO_CMD_STATS_RESTART          (1u << 0)
#define INO_CMD_BANDMAP_COMMIT         (1u << 1)
#define INO_CMD_MASK_COMMIT            (1u << 2)
#define INO_CMD_UPLOAD_DONE            (1u << 3)
#define INO_CMD_WRITER_CLEAR           (1u << 4)
#define INO_CMD_LOG_CLEAR              (1u << 5)
#define INO_CMD_SIG_COMMIT             (1u << 6)

/* STATUS */
#define INO_STATUS_READY               (1u << 0)
#define INO_STATUS_BANDMAP_BUSY        (1u << 1)
#define INO_STATUS_MASK_BUSY           (1u << 2)
#define INO_STATUS_BANDMAP_REFUSED     (1u << 3)
#define INO_STATUS_TABLE_ERR           (1u << 4)
#define INO_STATUS_WRITER_ERR          (1u << 5)
#define INO_STATUS_WRITER_WAIT         (1u << 6)
#define INO_STATUS_ACTIVE_VALID        (1u << 7)
#define INO_STATUS_ACTIVE_HOST         (1u << 8)
#define INO_STATUS_ACTIVE_BANK         (1u << 9)
#define INO_STATUS_PENDING             (1u << 10)
#define INO_STATUS_STALE               (1u << 11)
#define INO_STATUS_UPLOAD_OPEN         (1u << 12)
#define INO_STATUS_FACT_RUN            (1u << 13)
#define INO_STATUS_LOW_COUNT           (1u << 14)
#define INO_STATUS_SEGMENTED           (1u << 15)

/* FACT_STATUS */
#define INO_FACT_OUTCOME_MASK          0x0000000Fu
#define INO_FACT_OUTCOME_SHIFT         0u
#define INO_FACT_CAUSE_MASK            0x00000070u
#define INO_FACT_CAUSE_SHIFT           4u
#define INO_FACT_CAUSE_HOST_MODE       (1u << 4)
#define INO_FACT_CAUSE_UPLOAD          (1u << 5)
#define INO_FACT_CAUSE_PENDING         (1u << 6)
#define INO_FACT_SEGMENT_MASK          0x00000700u
#define INO_FACT_SEGMENT_SHIFT         8u

/* FACT_STATUS OUTCOME codes */
#define INO_OUTCOME_NONE               0u
#define INO_OUTCOME_GOOD               1u
#define INO_OUTCOME_LOW_COUNT          2u
#define INO_OUTCOME_PIVOT              3u
#define INO_OUTCOME_RANGE              4u
#define INO_OUTCOME_ABORT              5u
#define INO_OUTCOME_DISCARD            6u
#define INO_OUTCOME_STOP               7u
#define INO_OUTCOME_ABANDON            8u

/* Value registers */
#define INO_SAT_LEVEL_MASK             0x0000FFFFu
#define INO_SAT_LEVEL_SHIFT            0u
#define INO_THR_HI_MASK                0x0000FFFFu
#define INO_THR_HI_SHIFT               0u
#define INO_LOAD_SHIFT_MASK            0x0000003Fu
#define INO_LOAD_SHIFT_SHIFT           0u
#define INO_RING_BASE_MASK             0xFFFFFFF0u
#define INO_RING_BASE_SHIFT            0u
#define INO_W_EXP_MASK                 0x000000FFu
#define INO_W_EXP_SHIFT                0u
#define INO_UPLOAD_SEG_MASK            0x00000007u
#define INO_UPLOAD_SEG_SHIFT           0u

/* SEG_STATUS_g */
#define INO_SEG_VALID                  (1u << 0)
#define INO_SEG_HOST                   (1u << 1)
#define INO_SEG_STALE                  (1u << 2)
#define INO_SEG_PENDING                (1u << 3)
#define INO_SEG_ACTIVE_BANK            (1u << 4)
#define INO_SEG_FILLED                 (1u << 5)
#define INO_SEG_LIVE_BLOCKS_MASK       0x00000F00u
#define INO_SEG_LIVE_BLOCKS_SHIFT      8u
#define INO_SEG_OUTCOME_MASK           0x0000F000u
#define INO_SEG_OUTCOME_SHIFT          12u
#define INO_SEG_TARGETS_MASK           0x00FF0000u
#define INO_SEG_TARGETS_SHIFT          16u
#define INO_SEG_GENERATION_MASK        0xFF000000u
#define INO_SEG_GENERATION_SHIFT       24u

/* SIG_STATUS */
#define INO_SIG_PENDING                (1u << 0)
#define INO_SIG_TABLE_ERR              (1u << 1)
#define INO_SIG_GENERATION_MASK        0x0000FF00u
#define INO_SIG_GENERATION_SHIFT       8u

/* MF_THRESHOLD_k, MF_EXCL_THRESHOLD_k: signed 16.16, and the reset value */
#define INO_MF_THR_FRAC                16u
#define INO_MF_THR_RESET               0x7FFFFFFFu

/* Ring diagnostic window: entry word, DIAG_SEL and DIAG_STATUS */
#define INO_DIAG_STATE_MASK            0xC0000000u
#define INO_DIAG_STATE_SHIFT           30u
#define INO_DIAG_EPOCH_MASK            0x3C000000u
#define INO_DIAG_EPOCH_SHIFT           26u
#define INO_DIAG_BLOCK_MASK            0x0000FFFFu
#define INO_DIAG_BLOCK_SHIFT           0u
#define INO_DIAG_SEL_ENTRY_MASK        0x0000000Fu
#define INO_DIAG_SEL_ENTRY_SHIFT       0u
#define INO_DIAG_SEL_WORD_MASK         0x1FFF0000u
#define INO_DIAG_SEL_WORD_SHIFT        16u
#define INO_DIAG_DONE                  (1u << 0)
#define INO_DIAG_UNCORR                (1u << 1)
#define INO_DIAG_DEAD_MASK             0x000000FFu
#define INO_DIAG_DEAD_SHIFT            0u

/* IRQ_STATUS (write 1 to clear) and IRQ_ENABLE */
#define INO_IRQ_LINE_DONE              (1u << 0)
#define INO_IRQ_LINE_DROP              (1u << 1)
#define INO_IRQ_UNCORR                 (1u << 2)
#define INO_IRQ_WRITER_ERR             (1u << 3)
#define INO_IRQ_PIVOT                  (1u << 4)
#define INO_IRQ_REC_DROP               (1u << 5)
#define INO_IRQ_BANDMAP_REFUSED        (1u << 6)
#define INO_IRQ_TABLE_ERR              (1u << 7)
#define INO_IRQ_LOW_COUNT              (1u << 8)
#define INO_IRQ_ALL                    0x000001FFu

/* LOG_STATUS */
#define INO_LOG_STATUS_ENTRIES_MASK    0x0000001Fu
#define INO_LOG_STATUS_ENTRIES_SHIFT   0u
#define INO_LOG_STATUS_OVERFLOW        (1u << 8)

/* LOG_i entry word */
#define INO_LOG_DBL                    (1u << 31)
#define INO_LOG_LOST                   (1u << 30)
#define INO_LOG_SWEEP                  (1u << 29)
#define INO_LOG_MEM_MASK               0x0F000000u
#define INO_LOG_MEM_SHIFT              24u
#define INO_LOG_INST_MASK              0x00F00000u
#define INO_LOG_INST_SHIFT             20u
#define INO_LOG_SYNDROME_MASK          0x000003FFu
#define INO_LOG_SYNDROME_SHIFT         0u

/* BANDMAP_b */
#define INO_BANDMAP_FIRST_MASK         0x000000FFu
#define INO_BANDMAP_FIRST_SHIFT        0u
#define INO_BANDMAP_WIDTH_M1_MASK      0x00000300u
#define INO_BANDMAP_WIDTH_M1_SHIFT     8u

/* W_e entry */
#define INO_W_MANTISSA_MASK            0x00FFFFFFu
#define INO_W_MANTISSA_SHIFT           0u

/* Memory identifiers of ERR_m and LOG_i */
#define INO_MEM_ROWACC                 0u
#define INO_MEM_TRANSP                 1u
#define INO_MEM_RING                   2u
#define INO_MEM_WBANK                  3u
#define INO_MEM_MUBANK                 4u
#define INO_MEM_WORK                   5u
#define INO_MEM_FIFO                   6u
#define INO_MEM_BANDMAP                7u
#define INO_MEM_MASK                   8u
#define INO_MEM_KINDS                  9u

/* ============================================================================
 * Records in the memory ring
 * ============================================================================
 * A record is 16 bytes, stored little-endian as four 32-bit words. Word 3
 * holds bits 127:96 and word 0 bits 31:0. The time tag fills words 0 and 1.
 */
#define INO_REC_BYTES                  16u
#define INO_REC_WORDS                  4u

#define INO_REC_TYPE_MASK              0xC0000000u /* word 3 */
#define INO_REC_TYPE_SHIFT             30u
#define INO_REC_VOID                   0u
#define INO_REC_PIXEL                  1u
#define INO_REC_SUMMARY                2u

/* Pixel record, word 3 */
#define INO_PIX_LINE_MASK              0x3FFF0000u
#define INO_PIX_LINE_SHIFT             16u
#define INO_PIX_SAT                    (1u << 15)
#define INO_PIX_UNCORR                 (1u << 14)
#define INO_PIX_NO_STATS               (1u << 13)
#define INO_PIX_STALE                  (1u << 12)
#define INO_PIX_HOST                   (1u << 11)
#define INO_PIX_PIXEL_MASK             0x000007FFu
#define INO_PIX_PIXEL_SHIFT            0u
/* Pixel record, word 2: score as IEEE-754 binary32 */
#define INO_PIX_SCORE_WORD             2u

/* Summary record, word 3 */
#define INO_SUM_LINE_MASK              0x3F800000u
#define INO_SUM_LINE_SHIFT             23u
#define INO_SUM_NO_STATS               (1u << 22)
#define INO_SUM_STALE                  (1u << 21)
#define INO_SUM_HOST                   (1u << 20)
#define INO_SUM_DROPPED_MASK           0x000FF000u
#define INO_SUM_DROPPED_SHIFT          12u
#define INO_SUM_WINDOW_MASK            0x00000FF0u
#define INO_SUM_WINDOW_SHIFT           4u
#define INO_SUM_SATURATED_HI_MASK      0x0000000Fu /* saturated[11:8] */
#define INO_SUM_SATURATED_HI_SHIFT     0u
/* Summary record, word 2 */
#define INO_SUM_SATURATED_LO_MASK      0xFF000000u /* saturated[7:0] */
#define INO_SUM_SATURATED_LO_SHIFT     24u
#define INO_SUM_EXCLUDED_MASK          0x00FFF000u
#define INO_SUM_EXCLUDED_SHIFT         12u
#define INO_SUM_FLAGGED_MASK           0x00000FFFu
#define INO_SUM_FLAGGED_SHIFT          0u

#define INO_REC_TYPE(rec)              INO_FIELD((rec)[3], INO_REC_TYPE)
#define INO_REC_TIME(rec)              (((uint64_t)(rec)[1] << 32) | (rec)[0])
#define INO_SUM_SATURATED(rec) \
  ((INO_FIELD((rec)[3], INO_SUM_SATURATED_HI) << 8) | INO_FIELD((rec)[2], INO_SUM_SATURATED_LO))

#endif /* INO_RXD_REGS_H */
