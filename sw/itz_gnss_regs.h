/* Itzehoe-GNSS register map */

#ifndef ITZ_GNSS_REGS_H
#define ITZ_GNSS_REGS_H

#include <stdint.h>

/* Register access */
#define ITZ_REG(base, off) (*(volatile uint32_t *)((uintptr_t)(base) + (off)))

/* Block sizes */
#define ITZ_NUM_CH    48u
#define ITZ_NUM_LANES 8u
#define ITZ_NUM_SLOTS 64u
#define ITZ_REC_BYTES 32u

/* Global registers */
#define ITZ_ID                 0x000u
#define ITZ_ID_VALUE           0x495A4731u

#define ITZ_BUILD              0x004u
#define ITZ_BUILD_HIGH_DYNAMIC (1u << 0)
#define ITZ_BUILD_CH_SHIFT     8u
#define ITZ_BUILD_CH_MASK      (0xFFu << 8)
#define ITZ_BUILD_LANES_SHIFT  16u
#define ITZ_BUILD_LANES_MASK   (0xFFu << 16)

#define ITZ_CTRL               0x008u
#define ITZ_CTRL_FE_EN         (1u << 0)
#define ITZ_CTRL_FINE_EN       (1u << 1)
#define ITZ_CTRL_MEAS_EN       (1u << 2)

#define ITZ_VERSION             0x00Cu
#define ITZ_VERSION_MINOR_SHIFT 0u
#define ITZ_VERSION_MINOR_MASK  (0xFFu << 0)
#define ITZ_VERSION_MAJOR_SHIFT 8u
#define ITZ_VERSION_MAJOR_MASK  (0xFFu << 8)
#define ITZ_VERSION_MINOR_VALUE 0u
#define ITZ_VERSION_MAJOR_VALUE 1u

#define ITZ_IRQ_RAW            0x010u
#define ITZ_IRQ_ENABLE         0x014u
#define ITZ_IRQ_STATUS         0x018u

/* Interrupt sources */
#define ITZ_IRQ_EPOCH          (1u << 0)
#define ITZ_IRQ_TIME_MARK      (1u << 1)
#define ITZ_IRQ_TICK_DROP      (1u << 2)
#define ITZ_IRQ_SNAP_DONE      (1u << 3)
#define ITZ_IRQ_SNAP_REFUSE    (1u << 4)
#define ITZ_IRQ_SEARCH_DONE    (1u << 5)
#define ITZ_IRQ_HANDOVER       (1u << 6)
#define ITZ_IRQ_OVERRUN        (1u << 7)
#define ITZ_IRQ_COMMIT         (1u << 8)
#define ITZ_IRQ_DMA_MEAS       (1u << 9)
#define ITZ_IRQ_DMA_NAV        (1u << 10)
#define ITZ_IRQ_DMA_ACQ        (1u << 11)
#define ITZ_IRQ_MEAS_DROP      (1u << 12)
#define ITZ_IRQ_NAV_DROP       (1u << 13)
#define ITZ_IRQ_FE_ERROR       (1u << 14)
#define ITZ_IRQ_FINE_ERROR     (1u << 15)
#define ITZ_IRQ_AGC_WINDOW     (1u << 16)
#define ITZ_IRQ_SYNC_LOST      (1u << 17)

#define ITZ_FE_CFG             0x020u
#define ITZ_FE_CFG_BITS_SHIFT  0u
#define ITZ_FE_CFG_BITS_MASK   (0x3u << 0)
#define ITZ_FE_CFG_BITS_2      0u
#define ITZ_FE_CFG_BITS_3      1u
#define ITZ_FE_CFG_BITS_4      2u
#define ITZ_FE_CFG_SHIFT_SHIFT 4u
#define ITZ_FE_CFG_SHIFT_MASK  (0xFu << 4)

#define ITZ_FE_IF_FREQ         0x024u
#define ITZ_SAMPLE_LO          0x028u
#define ITZ_SAMPLE_HI          0x02Cu
#define ITZ_SAMPLE_HI_MASK     0xFFFFu

#define ITZ_RS_CFG             0x030u
#define ITZ_RS_CFG_SHIFT_MASK  0xFu
#define ITZ_RS_SB_FREQ         0x034u
#define ITZ_RS_RATE            0x038u

#define ITZ_SNAP_CTRL          0x040u
#define ITZ_SNAP_CTRL_LEN_MASK 0x3FFFu
#define ITZ_SNAP_CTRL_GO       (1u << 31)
#define ITZ_SNAP_STATUS        0x044u
#define ITZ_SNAP_STATUS_BUSY   (1u << 0)
#define ITZ_SNAP_STATUS_VALID  (1u << 1)
#define ITZ_SNAP_TAG_EPOCH     0x048u
#define ITZ_SNAP_TAG_SAMPLE_LO 0x04Cu
#define ITZ_SNAP_TAG_SAMPLE_HI 0x050u
#define ITZ_SNAP_TAG_PHASE     0x054u

#define ITZ_SRCH_CFG                0x060u
#define ITZ_SRCH_CFG_SLOT_SHIFT     0u
#define ITZ_SRCH_CFG_SLOT_MASK      (0x3Fu << 0)
#define ITZ_SRCH_CFG_LOG2N_SHIFT    6u
#define ITZ_SRCH_CFG_LOG2N_MASK     (0xFu << 6)
#define ITZ_SRCH_CFG_BLOCKS_SHIFT   10u
#define ITZ_SRCH_CFG_BLOCKS_MASK    (0x3Fu << 10)
#define ITZ_SRCH_CFG_SIDEBAND_SHIFT 16u
#define ITZ_SRCH_CFG_SIDEBAND_MASK  (0x3u << 16)
#define ITZ_SRCH_CFG_SIDEBAND_NONE  0u
#define ITZ_SRCH_CFG_SIDEBAND_UPPER 1u
#define ITZ_SRCH_CFG_SIDEBAND_LOWER 2u
#define ITZ_SRCH_CFG_SIDEBAND_BOTH  3u
#define ITZ_SRCH_CFG_MASKS_SHIFT    18u
#define ITZ_SRCH_CFG_MASKS_MASK     (0x7u << 18)
#define ITZ_SRCH_CFG_DEDUP_SHIFT    24u
#define ITZ_SRCH_CFG_DEDUP_MASK     (0xFu << 24)

#define ITZ_SRCH_DOP_START          0x064u
#define ITZ_SRCH_DOP_STEP           0x068u
#define ITZ_SRCH_DOP_COUNT          0x06Cu
#define ITZ_SRCH_DOP_COUNT_MASK     0xFFu
#define ITZ_SRCH_THRESHOLD          0x070u
#define ITZ_SRCH_THRESHOLD_MASK     0xFFFFu
#define ITZ_SRCH_CODE_INC           0x074u
#define ITZ_SRCH_SB_ROT             0x078u
#define ITZ_SRCH_SB_ROT_MASK        0x3FFFu
#define ITZ_SRCH_FINE_START_LO      0x07Cu
#define ITZ_SRCH_FINE_START_HI      0x080u
#define ITZ_SRCH_MASK(n)            (0x084u + 4u * (n))
#define ITZ_SRCH_MASK_FIRST_SHIFT   0u
#define ITZ_SRCH_MASK_FIRST_MASK    (0x3FFFu << 0)
#define ITZ_SRCH_MASK_LAST_SHIFT    16u
#define ITZ_SRCH_MASK_LAST_MASK     (0x3FFFu << 16)

#define ITZ_SRCH_CTRL               0x094u
#define ITZ_SRCH_CTRL_GO            (1u << 0)
#define ITZ_SRCH_CTRL_ABORT         (1u << 1)
#define ITZ_SRCH_STATUS             0x098u
#define ITZ_SRCH_STATUS_BUSY        (1u << 0)
#define ITZ_SRCH_STATUS_DONE        (1u << 1)
#define ITZ_SRCH_STATUS_ABORTED     (1u << 2)
#define ITZ_SRCH_STATUS_REFUSED     (1u << 3)
#define ITZ_SRCH_STATUS_CANDS_SHIFT 8u
#define ITZ_SRCH_STATUS_CANDS_MASK  (0xFFu << 8)
#define ITZ_SRCH_STATUS_ID_SHIFT    16u
#define ITZ_SRCH_STATUS_ID_MASK     (0xFFFFu << 16)
#define ITZ_SRCH_CYCLES             0x09Cu
#define ITZ_SRCH_DOP_START_HZ       0x0A0u
#define ITZ_SRCH_DOP_STEP_HZ        0x0A4u

#define ITZ_FA_CFG                  0x0B0u
#define ITZ_FA_CFG_T_SHIFT          0u
#define ITZ_FA_CFG_T_MASK           (0x3FFu << 0)
#define ITZ_FA_CFG_NB_SHIFT         10u
#define ITZ_FA_CFG_NB_MASK          (0x1Fu << 10)
#define ITZ_FA_CFG_NB0_SHIFT        15u
#define ITZ_FA_CFG_NB0_MASK         (0x7Fu << 15)
#define ITZ_FA_CFG_NF_LOG2_SHIFT    22u
#define ITZ_FA_CFG_NF_LOG2_MASK     (0xFu << 22)
#define ITZ_FA_RATE_THR             0x0B4u
#define ITZ_FA_RATE_THR_MASK        0xFFFFu
#define ITZ_FA_RES_THR              0x0B8u
#define ITZ_FA_RES_THR_MASK         0xFFFFu
#define ITZ_HZ_TO_NCO_LO            0x0BCu
#define ITZ_HZ_TO_NCO_HI            0x0C0u
#define ITZ_NOM_CODE_FREQ_LO        0x0C4u
#define ITZ_NOM_CODE_FREQ_HI        0x0C8u

#define ITZ_MEAS_STATUS             0x0D0u
#define ITZ_MEAS_STATUS_OPEN        (1u << 0)
#define ITZ_MEAS_STATUS_TICK_DROP   (1u << 1)
#define ITZ_MEAS_STATUS_MARK_LOST   (1u << 2)
#define ITZ_EPOCH_COUNT             0x0D4u
#define ITZ_OVERRUN_COUNT           0x0D8u
#define ITZ_LANE_BUSY               0x0E0u
#define ITZ_OVERRUN_LO              0x0E4u
#define ITZ_OVERRUN_HI              0x0E8u
#define ITZ_SYNC_CFG                0x0F0u
#define ITZ_SYNC_CFG_LEAD_SHIFT     0u
#define ITZ_SYNC_CFG_LEAD_MASK      (0x3Fu << 0)
#define ITZ_SYNC_CFG_LOCKED_ONLY    (1u << 6)
#define ITZ_SYNC_CFG_SHIFT_SHIFT    8u
#define ITZ_SYNC_CFG_SHIFT_MASK     (0xFu << 8)
#define ITZ_SYNC_CFG_SEC_EN         (1u << 18)
#define ITZ_SYNC_CFG_LIMIT_SHIFT    19u
#define ITZ_SYNC_CFG_LIMIT_MASK     (0x7Fu << 19)
#define ITZ_SYNC_CFG_LOSS_SHIFT     26u
#define ITZ_SYNC_CFG_LOSS_MASK      (0x7u << 26)
#define ITZ_FE_ERROR_COUNT          0x0F8u
#define ITZ_ERROR_COUNT_MASK        0xFFFFu

/* Loop coefficient sets */
#define ITZ_LOOP_COEF(set, k)       (0x100u + 0x20u * (set) + 4u * (k))
#define ITZ_LOOP_COEF_PERIOD_K      3u
#define ITZ_LOOP_COEF_CA_SET_K      4u
#define ITZ_LOOP_COEF_BOC_SET_K     5u
#define ITZ_LOOP_COEF_SEL_SHIFT     30u
#define ITZ_LOOP_COEF_SEL_MASK      (0x3u << 30)
#define ITZ_LOOP_COEF_PERIOD_SHIFT  30u
#define ITZ_LOOP_COEF_PERIOD_MASK   (0x3u << 30)

/* Record rings, r = ITZ_RING_MEAS, ITZ_RING_NAV or ITZ_RING_ACQ */
#define ITZ_RING_MEAS               0u
#define ITZ_RING_NAV                1u
#define ITZ_RING_ACQ                2u
#define ITZ_RING_BASE_LO(r)         (0x180u + 0x20u * (r))
#define ITZ_RING_BASE_HI(r)         (0x184u + 0x20u * (r))
#define ITZ_RING_SIZE(r)            (0x188u + 0x20u * (r))
#define ITZ_RING_SIZE_LOG2_MASK     0x1Fu
#define ITZ_RING_WR(r)              (0x18Cu + 0x20u * (r))
#define ITZ_RING_RD(r)              (0x190u + 0x20u * (r))
#define ITZ_RING_INDEX_MASK         0x1FFFFu
#define ITZ_RING_CTRL(r)            (0x194u + 0x20u * (r))
#define ITZ_RING_CTRL_ENABLE        (1u << 0)
#define ITZ_RING_CTRL_RESTART       (1u << 1)
#define ITZ_RING_STATUS(r)          (0x198u + 0x20u * (r))
#define ITZ_RING_STATUS_HALTED      (1u << 0)
#define ITZ_RING_STATUS_FULL        (1u << 1)
#define ITZ_RING_STATUS_DROP_SHIFT  16u
#define ITZ_RING_STATUS_DROP_MASK   (0xFFFFu << 16)

/* Code loading */
#define ITZ_CODE_SLOT               0x200u
#define ITZ_CODE_SLOT_MASK          0x3Fu
#define ITZ_CODE_DATA               0x204u
#define ITZ_CODE_LEN                0x208u
#define ITZ_CODE_LEN_CHIPS_MASK     0x1FFFu
#define ITZ_CODE_LEN_BOC            (1u << 16)
#define ITZ_CODE_GEN                0x20Cu
#define ITZ_CODE_GEN_G2_MASK        0x3FFu
#define ITZ_CODE_GEN_GO             (1u << 31)
#define ITZ_CODE_SEC_LEN            0x210u
#define ITZ_CODE_SEC_LEN_MASK       0x7Fu
#define ITZ_CODE_SEC(n)             (0x214u + 4u * (n))
#define ITZ_CODE_STATUS             0x224u
#define ITZ_CODE_STATUS_GEN_BUSY    (1u << 0)

/* AGC statistics */
#define ITZ_AGC_CFG                 0x240u
#define ITZ_AGC_CFG_WINDOW_MASK     0x1Fu
#define ITZ_AGC_STATUS              0x244u
#define ITZ_AGC_STATUS_COUNT_MASK   0xFFFFu
#define ITZ_AGC_I_HIST(k)           (0x260u + 4u * (k))
#define ITZ_AGC_Q_HIST(k)           (0x280u + 4u * (k))
#define ITZ_AGC_HIST_MASK           0x1FFFFFu

/* Channel ownership */
#define ITZ_OWN_CLAIM_LO            0xF00u
#define ITZ_OWN_CLAIM_HI            0xF04u
#define ITZ_OWN_RELEASE_LO          0xF08u
#define ITZ_OWN_RELEASE_HI          0xF0Cu
#define ITZ_OWN_FREE_LO             0xF10u
#define ITZ_OWN_FREE_HI             0xF14u
#define ITZ_OWN_FINE_LO             0xF18u
#define ITZ_OWN_FINE_HI             0xF1Cu
#define ITZ_OWN_HOST_LO             0xF20u
#define ITZ_OWN_HOST_HI             0xF24u
#define ITZ_OWN_FREE                0u
#define ITZ_OWN_FINE                1u
#define ITZ_OWN_HOST                2u

/* Channel registers */
#define ITZ_CH(c, off)              (0x1000u + 0x40u * (c) + (off))
#define ITZ_CH_CTRL                 0x00u
#define ITZ_CH_CTRL_CMD_MASK        0x3u
#define ITZ_CH_CTRL_START           1u
#define ITZ_CH_CTRL_COMMIT          2u
#define ITZ_CH_CTRL_STOP            3u
#define ITZ_CH_MODE                 0x04u
#define ITZ_CH_MODE_MODE_SHIFT      0u
#define ITZ_CH_MODE_MODE_MASK       (0x3u << 0)
#define ITZ_CH_MODE_IDLE            0u
#define ITZ_CH_MODE_FINE            1u
#define ITZ_CH_MODE_TRACK           2u
#define ITZ_CH_MODE_HOLD            3u
#define ITZ_CH_MODE_SLOT_SHIFT      2u
#define ITZ_CH_MODE_SLOT_MASK       (0x3Fu << 2)
#define ITZ_CH_MODE_INT_LEN_SHIFT   8u
#define ITZ_CH_MODE_INT_LEN_MASK    (0x1Fu << 8)
#define ITZ_CH_MODE_LOOP_SET_SHIFT  13u
#define ITZ_CH_MODE_LOOP_SET_MASK   (0x3u << 13)
#define ITZ_CH_SPACING              0x08u
#define ITZ_CH_SPACING_EL_SHIFT     0u
#define ITZ_CH_SPACING_EL_MASK      (0xFFu << 0)
#define ITZ_CH_SPACING_VEVL_SHIFT   8u
#define ITZ_CH_SPACING_VEVL_MASK    (0xFFu << 8)
#define ITZ_CH_CARR_FREQ_LO         0x0Cu
#define ITZ_CH_CARR_FREQ_HI         0x10u
#define ITZ_CH_CARR_RATE            0x14u
#define ITZ_CH_CARR_JERK            0x18u
#define ITZ_CH_CODE_FRAC            0x1Cu
#define ITZ_CH_CODE_CHIP            0x20u
#define ITZ_CH_CODE_CHIP_CHIP_SHIFT 0u
#define ITZ_CH_CODE_CHIP_CHIP_MASK  (0xFFFu << 0)
#define ITZ_CH_CODE_CHIP_SEC_SHIFT  16u
#define ITZ_CH_CODE_CHIP_SEC_MASK   (0x7Fu << 16)
#define ITZ_CH_CARR_PHASE           0x24u
#define ITZ_CH_START_LO             0x28u
#define ITZ_CH_START_HI             0x2Cu
#define ITZ_CH_CODE_FREQ_LO         0x30u
#define ITZ_CH_CODE_FREQ_HI         0x34u
#define ITZ_CH_STATUS               0x38u
#define ITZ_CH_STATUS_OWNER_SHIFT   0u
#define ITZ_CH_STATUS_OWNER_MASK    (0x3u << 0)
#define ITZ_CH_STATUS_PENDING       (1u << 2)
#define ITZ_CH_STATUS_CANCELLED     (1u << 3)
#define ITZ_CH_STATUS_OVERRUN       (1u << 4)
#define ITZ_CH_STATUS_ACTIVE        (1u << 5)
#define ITZ_CH_STATUS_MODE_SHIFT    6u
#define ITZ_CH_STATUS_MODE_MASK     (0x3u << 6)
#define ITZ_CH_STATUS_PLL_LOCK      (1u << 8)
#define ITZ_CH_STATUS_CODE_LOCK     (1u << 9)
#define ITZ_CH_STATUS_SLIP          (1u << 10)
#define ITZ_CH_STATUS_BIT_SYNC      (1u << 11)
#define ITZ_CH_STATUS_SEC_SYNC      (1u << 12)
#define ITZ_CH_STATUS_SYNC_LOST     (1u << 13)
#define ITZ_CH_STATUS_CN0_SHIFT     16u
#define ITZ_CH_STATUS_CN0_MASK      (0xFFu << 16)
#define ITZ_CH_STATUS_NAV_DROP_SHIFT 24u
#define ITZ_CH_STATUS_NAV_DROP_MASK (0xFFu << 24)
#define ITZ_CH_COMMIT_AT            0x3Cu

/* Commit field mask bits, as sent to the loop engine */
#define ITZ_FLD_MODE                (1u << 0)
#define ITZ_FLD_SLOT                (1u << 1)
#define ITZ_FLD_INT_LEN             (1u << 2)
#define ITZ_FLD_SPACING             (1u << 3)
#define ITZ_FLD_CARR_FREQ           (1u << 4)
#define ITZ_FLD_CARR_RATE           (1u << 5)
#define ITZ_FLD_CARR_JERK           (1u << 6)
#define ITZ_FLD_CODE_PHASE          (1u << 7)
#define ITZ_FLD_CARR_PHASE          (1u << 8)
#define ITZ_FLD_LOOP_SET            (1u << 9)
#define ITZ_FLD_SEC_INDEX           (1u << 10)
#define ITZ_FLD_CODE_FREQ           (1u << 11)

/* Record types, bits [7:0] of word 0 */
#define ITZ_REC_TYPE_MASK           0xFFull
#define ITZ_REC_EPOCH               0x01u
#define ITZ_REC_CHAN_MEAS           0x02u
#define ITZ_REC_TIME_MARK           0x03u
#define ITZ_REC_NAV                 0x04u
#define ITZ_REC_HANDOVER            0x05u

/* Epoch record, word 0 */
#define ITZ_EPOCH_W0_TICK_DROPPED   (1ull << 8)
#define ITZ_EPOCH_W0_NUMBER_SHIFT   32u

/* Epoch record, words 1 to 3 */
#define ITZ_EPOCH_W1_SAMPLE_MASK    0xFFFFFFFFFFFFull
#define ITZ_EPOCH_W2_LATCHED_MASK   0xFFFFFFFFFFFFull
#define ITZ_EPOCH_W3_ACTIVE_MASK    0xFFFFFFFFFFFFull

/* Channel measurement record, word 0 */
#define ITZ_MEAS_W0_CH_SHIFT        8u
#define ITZ_MEAS_W0_CH_MASK         (0x3Full << 8)
#define ITZ_MEAS_W0_VALID           (1ull << 16)
#define ITZ_MEAS_W0_PLL_LOCK        (1ull << 17)
#define ITZ_MEAS_W0_CODE_LOCK       (1ull << 18)
#define ITZ_MEAS_W0_SLIP            (1ull << 19)
#define ITZ_MEAS_W0_MODE_SHIFT      20u
#define ITZ_MEAS_W0_MODE_MASK       (0x3ull << 20)
#define ITZ_MEAS_W0_CN0_SHIFT       24u
#define ITZ_MEAS_W0_CN0_MASK        (0xFFull << 24)
#define ITZ_MEAS_W0_EPOCH_SHIFT     32u

/* Channel measurement record, words 1 and 2 */
#define ITZ_MEAS_W1_CODE_FRAC_MASK  0xFFFFFFFFull
#define ITZ_MEAS_W1_CODE_CHIP_SHIFT 32u
#define ITZ_MEAS_W1_CODE_CHIP_MASK  (0xFFFull << 32)
#define ITZ_MEAS_W1_SEC_SHIFT       48u
#define ITZ_MEAS_W1_SEC_MASK        (0x7Full << 48)
#define ITZ_MEAS_W2_CARR_FRAC_MASK  0xFFFFFFFFull
#define ITZ_MEAS_W2_CARR_CYCLES_SHIFT 32u

/* Time mark record, word 0 */
#define ITZ_MARK_W0_LOST            (1ull << 8)
#define ITZ_MARK_W0_NUMBER_SHIFT    32u

/* Time mark record, words 1 and 2 */
#define ITZ_MARK_W1_SAMPLE_MASK     0xFFFFFFFFFFFFull
#define ITZ_MARK_W2_CYCLES_MASK     0xFFFFull

/* Navigation record, word 0 */
#define ITZ_NAV_W0_CH_SHIFT         8u
#define ITZ_NAV_W0_CH_MASK          (0x3Full << 8)
#define ITZ_NAV_W0_COUNT_SHIFT      16u
#define ITZ_NAV_W0_COUNT_MASK       (0xFull << 16)
#define ITZ_NAV_W0_FINE_EDGE        (1ull << 20)
#define ITZ_NAV_W0_SYMBOL_SHIFT     32u

/* Navigation record, word 1 */
#define ITZ_NAV_W1_SAMPLE_MASK      0xFFFFFFFFFFFFull

/* Handover record, word 0 */
#define ITZ_HO_W0_STATUS_SHIFT      8u
#define ITZ_HO_W0_STATUS_MASK       (0x7ull << 8)
#define ITZ_HO_PASS                 0u
#define ITZ_HO_FAIL                 1u
#define ITZ_HO_LATE                 2u
#define ITZ_HO_ABORTED              3u
#define ITZ_HO_COARSE               4u
#define ITZ_HO_UNSUPPORTED          5u
#define ITZ_HO_W0_B0_SHIFT          11u
#define ITZ_HO_W0_B0_MASK           (0x1Full << 11)
#define ITZ_HO_W0_CH_SHIFT          16u
#define ITZ_HO_W0_CH_MASK           (0x3Full << 16)
#define ITZ_HO_W0_SLOT_SHIFT        22u
#define ITZ_HO_W0_SLOT_MASK         (0x3Full << 22)
#define ITZ_HO_W0_SEARCH_SHIFT      32u
#define ITZ_HO_W0_SEARCH_MASK       (0xFFFFull << 32)
#define ITZ_HO_W0_HYP_SHIFT         48u
#define ITZ_HO_W0_HYP_MASK          (0x7Full << 48)
#define ITZ_HO_W0_SEQ_SHIFT         56u
#define ITZ_HO_W0_SEQ_MASK          (0xFFull << 56)

/* Handover record, words 1 to 3 */
#define ITZ_HO_W1_REF_SAMPLE_MASK   0xFFFFFFFFFFFFull
#define ITZ_HO_W1_RATE_STAT_SHIFT   48u
#define ITZ_HO_W1_RATE_STAT_MASK    (0xFFFFull << 48)
#define ITZ_HO_W2_CODE_FRAC_MASK    0xFFFFFFFFull
#define ITZ_HO_W2_CODE_CHIP_SHIFT   32u
#define ITZ_HO_W2_CODE_CHIP_MASK    (0xFFFull << 32)
#define ITZ_HO_W2_RES_STAT_SHIFT    48u
#define ITZ_HO_W2_RES_STAT_MASK     (0xFFFFull << 48)
#define ITZ_HO_W3_DOPPLER_MASK      0xFFFFFFFFull
#define ITZ_HO_W3_RATE_SHIFT        32u

#endif
