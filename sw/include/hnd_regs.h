/* Hunedoara-SCL register map: APB byte offsets, field shifts and in-place masks */
#ifndef HND_REGS_H
#define HND_REGS_H

/* Block */
#define HND_REG_ID                 0x000u
#define HND_REG_BUILD              0x004u
#define HND_REG_CTRL               0x008u
#define HND_REG_COMMIT             0x00Cu
#define HND_REG_TABLE_COUNT        0x010u
#define HND_REG_MARGIN_THRESH      0x014u
#define HND_REG_STATUS             0x01Cu
#define HND_REG_IRQ_ENABLE         0x020u
#define HND_REG_IRQ_PENDING        0x024u
#define HND_REG_SLOT_COUNT         0x028u
#define HND_REG_BUS_ERR_STATUS     0x02Cu

/* Descriptor and status rings */
#define HND_REG_DESC_BASE_LO       0x030u
#define HND_REG_DESC_BASE_HI       0x034u
#define HND_REG_DESC_SIZE_LOG      0x038u
#define HND_REG_DESC_WR_IDX        0x03Cu
#define HND_REG_DESC_RD_IDX        0x040u
#define HND_REG_STAT_BASE_LO       0x050u
#define HND_REG_STAT_BASE_HI       0x054u
#define HND_REG_STAT_SIZE_LOG      0x058u
#define HND_REG_STAT_WR_IDX        0x05Cu
#define HND_REG_STAT_RD_IDX        0x060u

/* Per-slot counters, latched at the end of each slot */
#define HND_REG_CNT_SLOT           0x080u
#define HND_REG_CNT_JOBS           0x084u
#define HND_REG_CNT_MERGED         0x088u
#define HND_REG_CNT_DETECTED       0x08Cu
#define HND_REG_CNT_EARLY          0x090u
#define HND_REG_CNT_DROPPED        0x094u
#define HND_REG_CNT_INVALID        0x098u
#define HND_REG_CNT_MISSING        0x09Cu

/* Free-running error counters, saturating at 0xFFFFFFFF */
#define HND_REG_ERR_FRAMING        0x0A0u
#define HND_REG_ERR_STROBE         0x0A4u
#define HND_REG_ERR_DESC_OVF       0x0A8u
#define HND_REG_ERR_STAT_OVF       0x0ACu
#define HND_REG_ERR_BUS            0x0B0u
#define HND_REG_ERR_SLOT_LOST      0x0B4u

/* Per-slot counter of jobs whose second pass ran, latched with the others */
#define HND_REG_CNT_ESCALATED      0x0B8u

/* Per-slot counter of jobs that the CCE-energy screen retired, latched with the others */
#define HND_REG_CNT_SCREENED       0x0BCu

/* Metric-stop configuration, written only while STATUS.CFG_IDLE is set. The class of a
   job is the number of boundaries B1 to B3 at or below its K, and table 4 x level + class
   serves it. Register i of a table holds entries 2i and 2i + 1. */
#define HND_MSTOP_STEPS            16u
#define HND_MSTOP_LEVELS           5u
#define HND_MSTOP_CLASSES          4u
#define HND_MSTOP_TABLES           20u
#define HND_MSTOP_TABLE_REGS       8u
#define HND_REG_MSTOP_BOUNDS       0x0C0u
#define HND_REG_MSTOP_TABLE_BASE   0x400u
#define HND_REG_MSTOP_TABLE_STRIDE 0x040u
#define HND_REG_MSTOP_TABLE(t, i) \
  (HND_REG_MSTOP_TABLE_BASE + HND_REG_MSTOP_TABLE_STRIDE * (unsigned)(t) + 4u * (unsigned)(i))
#define HND_MSTOP_TABLE_INDEX(level, cls) (HND_MSTOP_CLASSES * (unsigned)(level) + (unsigned)(cls))

/* Gate threshold of table t, static like the tables. Reads 0 without the adaptive list. */
#define HND_REG_GATE_THRESH_OFFSET 0x020u
#define HND_REG_GATE_THRESH(t) \
  (HND_REG_MSTOP_TABLE_BASE + HND_REG_MSTOP_TABLE_STRIDE * (unsigned)(t) + \
   HND_REG_GATE_THRESH_OFFSET)
#define HND_GATE_THRESH_SHIFT      0u
#define HND_GATE_THRESH_MASK       0x00000FFFu
#define HND_GATE_THRESH_NO_LIMIT   0xFFFu

/* Screen threshold of table t in energy units per CCE, static like the tables. A job of
   AL CCEs is screened when its energy is below threshold x AL, so 0 screens nothing. */
#define HND_REG_SCREEN_THRESH_OFFSET 0x024u
#define HND_REG_SCREEN_THRESH(t) \
  (HND_REG_MSTOP_TABLE_BASE + HND_REG_MSTOP_TABLE_STRIDE * (unsigned)(t) + \
   HND_REG_SCREEN_THRESH_OFFSET)
#define HND_SCREEN_THRESH_SHIFT    0u
#define HND_SCREEN_THRESH_MASK     0x00000FFFu
#define HND_SCREEN_THRESH_NONE     0u

/* Shadow configuration bank */
#define HND_NUM_ENTRIES            64u
#define HND_NUM_CARRIERS           4u
#define HND_NUM_RNTIS              8u
#define HND_REG_ENTRY_BASE         0x100u
#define HND_REG_ENTRY(i)           (HND_REG_ENTRY_BASE + 4u * (unsigned)(i))
#define HND_REG_CARRIER_BASE       0x200u
#define HND_REG_CARRIER_STRIDE     0x040u
#define HND_CAR_RNTI0              0x000u
#define HND_CAR_RNTI_VALID         0x020u
#define HND_CAR_SIZES              0x024u
#define HND_CAR_CCE_BASE           0x028u
#define HND_CAR_CCE_COUNT          0x02Cu
#define HND_REG_CARRIER(c)         (HND_REG_CARRIER_BASE + HND_REG_CARRIER_STRIDE * (unsigned)(c))
#define HND_REG_CAR_RNTI(c, j)     (HND_REG_CARRIER(c) + HND_CAR_RNTI0 + 4u * (unsigned)(j))
#define HND_REG_CAR_RNTI_VALID(c)  (HND_REG_CARRIER(c) + HND_CAR_RNTI_VALID)
#define HND_REG_CAR_SIZES(c)       (HND_REG_CARRIER(c) + HND_CAR_SIZES)
#define HND_REG_CAR_CCE_BASE(c)    (HND_REG_CARRIER(c) + HND_CAR_CCE_BASE)
#define HND_REG_CAR_CCE_COUNT(c)   (HND_REG_CARRIER(c) + HND_CAR_CCE_COUNT)

/* ID: block tag and release 1.3 */
#define HND_ID_TAG_SHIFT           16u
#define HND_ID_TAG_MASK            0xFFFF0000u
#define HND_ID_MAJOR_SHIFT         8u
#define HND_ID_MAJOR_MASK          0x0000FF00u
#define HND_ID_MINOR_SHIFT         0u
#define HND_ID_MINOR_MASK          0x000000FFu
#define HND_ID_TAG                 0x484Eu
#define HND_VERSION_MAJOR          1u
#define HND_VERSION_MINOR          3u
#define HND_ID_VALUE               ((HND_ID_TAG << HND_ID_TAG_SHIFT) | \
                                    (HND_VERSION_MAJOR << HND_ID_MAJOR_SHIFT) | \
                                    (HND_VERSION_MINOR << HND_ID_MINOR_SHIFT))

/* BUILD */
#define HND_BUILD_ENGINES_SHIFT    0u
#define HND_BUILD_ENGINES_MASK     0x00000003u
#define HND_BUILD_FAST_SHIFT       4u
#define HND_BUILD_FAST_MASK        0x00000010u
#define HND_BUILD_EARLY_SHIFT      5u
#define HND_BUILD_EARLY_MASK       0x00000020u
#define HND_BUILD_ADAPTIVE_SHIFT   6u
#define HND_BUILD_ADAPTIVE_MASK    0x00000040u
#define HND_BUILD_ADAPTIVE         HND_BUILD_ADAPTIVE_MASK
#define HND_BUILD_NMAX_LOG_SHIFT   8u
#define HND_BUILD_NMAX_LOG_MASK    0x00000F00u

/* CTRL */
#define HND_CTRL_ENABLE_SHIFT      0u
#define HND_CTRL_ENABLE_MASK       0x00000001u
#define HND_CTRL_ET_ENABLE_SHIFT   1u
#define HND_CTRL_ET_ENABLE_MASK    0x00000002u
#define HND_CTRL_AL_ENABLE_SHIFT   2u
#define HND_CTRL_AL_ENABLE_MASK    0x00000004u
#define HND_CTRL_AL_ENABLE         HND_CTRL_AL_ENABLE_MASK
#define HND_CTRL_SCREEN_ENABLE_SHIFT 3u
#define HND_CTRL_SCREEN_ENABLE_MASK  0x00000008u
#define HND_CTRL_SCREEN_ENABLE       HND_CTRL_SCREEN_ENABLE_MASK

/* COMMIT */
#define HND_COMMIT_PENDING_SHIFT   0u
#define HND_COMMIT_PENDING_MASK    0x00000001u

/* TABLE_COUNT, MARGIN_THRESH, MSTOP_BOUNDS and MSTOP_TABLE */
#define HND_TABLE_COUNT_SHIFT      0u
#define HND_TABLE_COUNT_MASK       0x0000007Fu
#define HND_MARGIN_THRESH_SHIFT    0u
#define HND_MARGIN_THRESH_MASK     0x00000FFFu
#define HND_MSTOP_EVEN_SHIFT       0u
#define HND_MSTOP_EVEN_MASK        0x00000FFFu
#define HND_MSTOP_ODD_SHIFT        16u
#define HND_MSTOP_ODD_MASK         0x0FFF0000u
#define HND_MSTOP_B1_SHIFT         0u
#define HND_MSTOP_B1_MASK          0x000000FFu
#define HND_MSTOP_B2_SHIFT         8u
#define HND_MSTOP_B2_MASK          0x0000FF00u
#define HND_MSTOP_B3_SHIFT         16u
#define HND_MSTOP_B3_MASK          0x00FF0000u

/* STATUS */
#define HND_STATUS_TURN_SHIFT      0u
#define HND_STATUS_TURN_MASK       0x00000001u
#define HND_STATUS_WALKING_SHIFT   1u
#define HND_STATUS_WALKING_MASK    0x00000002u
#define HND_STATUS_IN_FLIGHT_SHIFT 2u
#define HND_STATUS_IN_FLIGHT_MASK  0x00000004u
#define HND_STATUS_HALF_SHIFT      3u
#define HND_STATUS_HALF_MASK       0x00000008u
#define HND_STATUS_CFG_IDLE_SHIFT  4u
#define HND_STATUS_CFG_IDLE_MASK   0x00000010u
#define HND_STATUS_CFG_IDLE        HND_STATUS_CFG_IDLE_MASK

/* IRQ_ENABLE and IRQ_PENDING bits */
#define HND_IRQ_SLOT_DONE          0u
#define HND_IRQ_DESC_WRITTEN       1u
#define HND_IRQ_RING_OVERFLOW      2u
#define HND_IRQ_BUS_ERROR          3u
#define HND_IRQ_STREAM_ERROR       4u
#define HND_IRQ_OVERRUN            5u
#define HND_IRQ_MASK               0x0000003Fu

/* BUS_ERR_STATUS */
#define HND_BUS_ERR_STICKY_SHIFT   0u
#define HND_BUS_ERR_STICKY_MASK    0x00000001u

/* Ring registers */
#define HND_RING_BASE_HI_MASK      0x000000FFu
#define HND_RING_SIZE_LOG_MASK     0x0000000Fu
#define HND_RING_IDX_MASK          0x0000FFFFu

/* Counters */
#define HND_CNT_MASK               0x0000FFFFu

/* ENTRY */
#define HND_ENTRY_FIRST_CCE_SHIFT  0u
#define HND_ENTRY_FIRST_CCE_MASK   0x000000FFu
#define HND_ENTRY_AL_SHIFT         8u
#define HND_ENTRY_AL_MASK          0x00000700u
#define HND_ENTRY_CARRIER_SHIFT    12u
#define HND_ENTRY_CARRIER_MASK     0x00003000u
#define HND_ENTRY_SIZE_MASK_SHIFT  16u
#define HND_ENTRY_SIZE_MASK_MASK   0x000F0000u
#define HND_ENTRY_PRIO_SHIFT       24u
#define HND_ENTRY_PRIO_MASK        0x03000000u
#define HND_ENTRY_KIND_SHIFT       28u
#define HND_ENTRY_KIND_MASK        0x10000000u
#define HND_ENTRY_KIND_PDCCH       0u
#define HND_ENTRY_KIND_PBCH        1u
#define HND_ENTRY_PBCH_AL          3u
#define HND_PBCH_A                 32u

/* Carrier record */
#define HND_CAR_RNTI_MASK          0x0000FFFFu
#define HND_CAR_RNTI_VALID_MASK    0x000000FFu
#define HND_CAR_SIZE_SHIFT(n)      (8u * (unsigned)(n))
#define HND_CAR_SIZE_MASK(n)       (0xFFu << HND_CAR_SIZE_SHIFT(n))
#define HND_CAR_CCE_BASE_MASK      0x000000FFu
#define HND_CAR_CCE_COUNT_MASK     0x000001FFu

/* Ring records: a descriptor is four 16-byte beats, words 0 to 15, and a status record one */
#define HND_DESC_BYTES             64u
#define HND_STAT_BYTES             16u

/* Descriptor word 0 */
#define HND_DESC_W0_SLOT_SHIFT     0u
#define HND_DESC_W0_SLOT_MASK      0x0000FFFFu
#define HND_DESC_W0_ENTRY_SHIFT    16u
#define HND_DESC_W0_ENTRY_MASK     0x003F0000u
#define HND_DESC_W0_CARRIER_SHIFT  22u
#define HND_DESC_W0_CARRIER_MASK   0x00C00000u
#define HND_DESC_W0_FIRST_CCE_SHIFT 24u
#define HND_DESC_W0_FIRST_CCE_MASK 0xFF000000u

/* Descriptor word 1 */
#define HND_DESC_W1_AL_SHIFT       0u
#define HND_DESC_W1_AL_MASK        0x00000007u
#define HND_DESC_W1_A_SHIFT        8u
#define HND_DESC_W1_A_MASK         0x0000FF00u
#define HND_DESC_W1_RNTI_IDX_SHIFT 16u
#define HND_DESC_W1_RNTI_IDX_MASK  0x00070000u
#define HND_DESC_W1_KIND_SHIFT     19u
#define HND_DESC_W1_KIND_MASK      0x00080000u
#define HND_DESC_KIND_RNTI         0u
#define HND_DESC_KIND_PBCH         1u

/* Descriptor words 2 and 3 */
#define HND_DESC_W2_RNTI_SHIFT     0u
#define HND_DESC_W2_RNTI_MASK      0x0000FFFFu
#define HND_DESC_W2_METRIC_SHIFT   16u
#define HND_DESC_W2_METRIC_MASK    0x0FFF0000u
#define HND_DESC_W3_MARGIN_SHIFT   0u
#define HND_DESC_W3_MARGIN_MASK    0x00000FFFu
#define HND_DESC_W3_JOB_SHIFT      16u
#define HND_DESC_W3_JOB_MASK       0x003F0000u

/* Payload bit a_i is bit 31 - (i mod 32) of word 7 - floor(i / 32) for i < 128, and of word
   11 - floor((i - 128) / 32) above */

/* Descriptor word 12, the first word of beat 3 */
#define HND_DESC_W12_CYCLES_SHIFT      0u
#define HND_DESC_W12_CYCLES_MASK       0x0000FFFFu
#define HND_DESC_W12_PATH_SHIFT        16u
#define HND_DESC_W12_PATH_MASK         0x00070000u
#define HND_DESC_W12_EARLY_BUILD_SHIFT 19u
#define HND_DESC_W12_EARLY_BUILD_MASK  0x00080000u
#define HND_DESC_W12_ET_ENABLED_SHIFT  20u
#define HND_DESC_W12_ET_ENABLED_MASK   0x00100000u
#define HND_DESC_W12_LIST_SHIFT        21u
#define HND_DESC_W12_LIST_MASK         0x03E00000u
#define HND_DESC_W12_AL_ENABLED_SHIFT  26u
#define HND_DESC_W12_AL_ENABLED_MASK   0x04000000u
#define HND_DESC_W12_ESCALATED_SHIFT   27u
#define HND_DESC_W12_ESCALATED_MASK    0x08000000u
#define HND_DESC_LIST_SHORT            2u
#define HND_DESC_LIST_FULL             8u

/* Status record word 0 */
#define HND_STAT_W0_SLOT_SHIFT     0u
#define HND_STAT_W0_SLOT_MASK      0x0000FFFFu
#define HND_STAT_W0_ENTRY_SHIFT    16u
#define HND_STAT_W0_ENTRY_MASK     0x003F0000u
#define HND_STAT_W0_OUTCOME_SHIFT  24u
#define HND_STAT_W0_OUTCOME_MASK   0x03000000u
#define HND_STAT_W0_INVALID        0x04000000u
#define HND_STAT_W0_MISSING_CCE    0x08000000u
#define HND_STAT_W0_LOST_DESC      0x10000000u
#define HND_STAT_W0_NOT_WALKED     0x20000000u
#define HND_OUTCOME_NOT_DETECTED   0u
#define HND_OUTCOME_DETECTED       1u
#define HND_OUTCOME_EARLY          2u
#define HND_OUTCOME_DROPPED        3u

/* Status record word 1: the entry as walked, and per size position the outcome of its job */
#define HND_STAT_W1_SIZE_MASK_SHIFT     0u
#define HND_STAT_W1_SIZE_MASK_MASK      0x0000000Fu
#define HND_STAT_W1_SIZE_DETECTED_SHIFT 4u
#define HND_STAT_W1_SIZE_DETECTED_MASK  0x000000F0u
#define HND_STAT_W1_SIZE_EARLY_SHIFT    8u
#define HND_STAT_W1_SIZE_EARLY_MASK     0x00000F00u
#define HND_STAT_W1_SIZE_DROPPED_SHIFT  12u
#define HND_STAT_W1_SIZE_DROPPED_MASK   0x0000F000u
#define HND_STAT_W1_FIRST_CCE_SHIFT     16u
#define HND_STAT_W1_FIRST_CCE_MASK      0x00FF0000u
#define HND_STAT_W1_AL_SHIFT            24u
#define HND_STAT_W1_AL_MASK             0x07000000u
#define HND_STAT_W1_KIND_SHIFT          27u
#define HND_STAT_W1_KIND_MASK           0x08000000u
#define HND_STAT_W1_CARRIER_SHIFT       28u
#define HND_STAT_W1_CARRIER_MASK        0x30000000u
#define HND_STAT_W1_PRIO_SHIFT          30u
#define HND_STAT_W1_PRIO_MASK           0xC0000000u

/* Status record word 2: invalid-entry reasons, and a screened bit per size position */
#define HND_STAT_W2_BAD_AL         0x00000001u
#define HND_STAT_W2_EMPTY_MASK     0x00000002u
#define HND_STAT_W2_SIZE_RANGE     0x00000004u
#define HND_STAT_W2_K_ABOVE_E      0x00000008u
#define HND_STAT_W2_CCE_RANGE      0x00000010u
#define HND_STAT_W2_PBCH_FORM      0x00000020u
#define HND_STAT_W2_SCREENED_SHIFT 6u
#define HND_STAT_W2_SCREENED_MASK  0x000003C0u

#endif
