/* ===========================================================================
 * dwk_regs.h : register map of the GNSS baseband
 * =========================================================================== */

#ifndef DWK_REGS_H
#define DWK_REGS_H

/* ===========================================================================
 * Address blocks (byte offsets from the APB base)
 * =========================================================================== */
#define DWK_GLOBAL_BASE              0x00000u
#define DWK_TM_BASE                  0x01000u
#define DWK_ACQ_BASE                 0x02000u
#define DWK_FE_BASE                  0x03000u
#define DWK_CODE_CTRL_BASE(b)        (0x04000u + 0x100u * (b))
#define DWK_BAND_BASE(b)             (0x10000u + 0x4000u * (b))
#define DWK_CODE_RAM_BASE(b)         (0x40000u + 0x8000u * (b))

/* ===========================================================================
 * Global registers
 * =========================================================================== */
#define DWK_ID                       0x000u
#define DWK_CONFIG                   0x004u
#define DWK_TIME_LO                  0x008u
#define DWK_TIME_HI                  0x00Cu
#define DWK_STATUS                   0x010u
#define DWK_IRQ_STATUS               0x020u
#define DWK_IRQ_ENABLE               0x024u
#define DWK_DUMP_READY(b)            (0x030u + 4u * (b))
#define DWK_LOCK_LOSS(b)             (0x040u + 4u * (b))

#define DWK_ID_VALUE                 0x44574B47u

#define DWK_CONFIG_BANDS_SHIFT       0u
#define DWK_CONFIG_BANDS_MASK        0x0000000Fu
#define DWK_CONFIG_CHANNELS_SHIFT    4u
#define DWK_CONFIG_CHANNELS_MASK     0x00000FF0u
#define DWK_STATUS_PHASE_SHIFT       0u
#define DWK_STATUS_PHASE_MASK        0x0000000Fu

/* Interrupt causes (IRQ_STATUS and IRQ_ENABLE bits) */
#define DWK_IRQ_DUMP_READY           (1u << 0)
#define DWK_IRQ_LOCK_LOSS            (1u << 1)
#define DWK_IRQ_COMMIT_DONE          (1u << 2)
#define DWK_IRQ_COMMIT_ERR           (1u << 3)
#define DWK_IRQ_START_LATE           (1u << 4)
#define DWK_IRQ_LOOP_OVERRUN         (1u << 5)
#define DWK_IRQ_STROBE_FAULT         (1u << 6)
#define DWK_IRQ_STROBE_SKEW          (1u << 7)
#define DWK_IRQ_EPOCH_LATE           (1u << 8)
#define DWK_IRQ_MEAS_READY           (1u << 9)
#define DWK_IRQ_MEAS_OVERFLOW        (1u << 10)
#define DWK_IRQ_PPS_LATE             (1u << 11)
#define DWK_IRQ_PPS_FIRED            (1u << 12)
#define DWK_IRQ_EVENT                (1u << 13)
#define DWK_IRQ_EVENT_OVERFLOW       (1u << 14)
#define DWK_IRQ_HIST_READY           (1u << 15)
#define DWK_IRQ_ACQ_DONE             (1u << 16)
#define DWK_IRQ_ACQ_QUEUE_FULL       (1u << 17)
#define DWK_IRQ_ECC_SINGLE           (1u << 18)
#define DWK_IRQ_ECC_DOUBLE           (1u << 19)
#define DWK_IRQ_CODE_UNDERRUN        (1u << 20)
#define DWK_IRQ_MASK                 0x001FFFFFu
#define DWK_CHANNELS                 12u
#define DWK_CHANNEL_MASK             0x00000FFFu
#define DWK_IRQ_SUMMARIES            (DWK_IRQ_DUMP_READY | DWK_IRQ_LOCK_LOSS)

/* ===========================================================================
 * Band block: staging registers
 * =========================================================================== */
#define DWK_P_CODE                   0x000u
#define DWK_P_TAPS                   0x004u
#define DWK_P_INIT                   0x008u
#define DWK_P_BASE                   0x00Cu
#define DWK_P_SEC                    0x010u
#define DWK_P_SEC_BITS(i)            (0x014u + 4u * (i))
#define DWK_D_CODE                   0x024u
#define DWK_D_TAPS                   0x028u
#define DWK_D_INIT                   0x02Cu
#define DWK_D_BASE                   0x030u
#define DWK_D_SEC                    0x034u
#define DWK_D_SEC_BITS(i)            (0x038u + 4u * (i))
#define DWK_WEIGHTS                  0x048u
#define DWK_SPACING                  0x04Cu
#define DWK_INTEG                    0x050u
#define DWK_RATE                     0x054u
#define DWK_AID                      0x058u
#define DWK_CARRIER                  0x05Cu
#define DWK_PHASE                    0x060u
#define DWK_CODE_FRAC                0x064u
#define DWK_START_LO                 0x068u
#define DWK_START_HI                 0x06Cu
#define DWK_LOOP                     0x070u
#define DWK_PLL1                     0x074u
#define DWK_PLL2                     0x078u
#define DWK_PLL3                     0x07Cu
#define DWK_FLL1                     0x080u
#define DWK_FLL2                     0x084u
#define DWK_DLL1                     0x088u
#define DWK_DLL2                     0x08Cu
#define DWK_CLOCK_ON                 0x090u
#define DWK_CLOCK_OFF                0x094u
#define DWK_PLOCK_ON                 0x098u
#define DWK_PLOCK_OFF                0x09Cu

/* Code words (P_CODE, D_CODE) */
#define DWK_CODE_LENGTH_SHIFT        0u
#define DWK_CODE_LENGTH_MASK         0x00003FFFu
#define DWK_CODE_STAGES_SHIFT        16u
#define DWK_CODE_STAGES_MASK         0x000F0000u
#define DWK_CODE_MEMORY              (1u << 24)

/* Tap and initial state pairs (P_TAPS, P_INIT, D_TAPS, D_INIT) */
#define DWK_PAIR_FIRST_SHIFT         0u
#define DWK_PAIR_FIRST_MASK          0x00003FFFu
#define DWK_PAIR_SECOND_SHIFT        16u
#define DWK_PAIR_SECOND_MASK         0x3FFF0000u

#define DWK_BASE_MASK                0x00000FFFu

/* Secondary code words (P_SEC, D_SEC, and the last SEC_BITS word) */
#define DWK_SEC_LENGTH_SHIFT         0u
#define DWK_SEC_LENGTH_MASK          0x0000007Fu
#define DWK_SEC_START_SHIFT          8u
#define DWK_SEC_START_MASK           0x00007F00u
#define DWK_SEC_BITS_TOP_MASK        0x0000000Fu

/* WEIGHTS */
#define DWK_WEIGHTS_PILOT_W0_SHIFT   0u
#define DWK_WEIGHTS_PILOT_W0_MASK    0x0000000Fu
#define DWK_WEIGHTS_PILOT_W1_SHIFT   4u
#define DWK_WEIGHTS_PILOT_W1_MASK    0x000000F0u
#define DWK_WEIGHTS_PILOT_W6_SHIFT   8u
#define DWK_WEIGHTS_PILOT_W6_MASK    0x00000F00u
#define DWK_WEIGHTS_DATA_W0_SHIFT    16u
#define DWK_WEIGHTS_DATA_W0_MASK     0x000F0000u
#define DWK_WEIGHTS_DATA_W1_SHIFT    20u
#define DWK_WEIGHTS_DATA_W1_MASK     0x00F00000u
#define DWK_WEIGHTS_DATA_W6_SHIFT    24u
#define DWK_WEIGHTS_DATA_W6_MASK     0x0F000000u

/* SPACING, INTEG and AID */
#define DWK_SPACING_DE_SHIFT         0u
#define DWK_SPACING_DE_MASK          0x0000001Fu
#define DWK_SPACING_DV_SHIFT         8u
#define DWK_SPACING_DV_MASK          0x00003F00u
#define DWK_INTEG_K_SHIFT            0u
#define DWK_INTEG_K_MASK             0x0000001Fu
#define DWK_INTEG_REF_DATA           (1u << 8)
#define DWK_AID_SCALE_MASK           0x00FFFFFFu

/* LOOP */
#define DWK_LOOP_CARRIER_OPEN        (1u << 0)
#define DWK_LOOP_CODE_OPEN           (1u << 1)
#define DWK_LOOP_COSTAS              (1u << 2)
#define DWK_LOOP_LOCK_SHIFT_SHIFT    8u
#define DWK_LOOP_LOCK_SHIFT_MASK     0x00000F00u
#define DWK_LOOP_DLL_SCALE_SHIFT     12u
#define DWK_LOOP_DLL_SCALE_MASK      0x0000F000u
#define DWK_LOOP_JUMP_COUNT_SHIFT    16u
#define DWK_LOOP_JUMP_COUNT_MASK     0x00FF0000u
#define DWK_LOOP_PLL_SCALE_SHIFT     24u
#define DWK_LOOP_PLL_SCALE_MASK      0x0F000000u
#define DWK_LOOP_FLL_SCALE_SHIFT     28u
#define DWK_LOOP_FLL_SCALE_MASK      0xF0000000u

/* ===========================================================================
 * Band block: commit
 * =========================================================================== */
#define DWK_COMMIT                   0x100u
#define DWK_COMMIT_STATUS            0x104u

#define DWK_COMMIT_CHANNEL_SHIFT     0u
#define DWK_COMMIT_CHANNEL_MASK      0x0000000Fu
#define DWK_COMMIT_MODE_SHIFT        8u
#define DWK_COMMIT_MODE_MASK         0x00000300u
#define DWK_COMMIT_MODE_UPDATE       0u
#define DWK_COMMIT_MODE_START        1u
#define DWK_COMMIT_MODE_STOP         2u

#define DWK_COMMIT_STATUS_PENDING       (1u << 0)
#define DWK_COMMIT_STATUS_RESULT_SHIFT  4u
#define DWK_COMMIT_STATUS_RESULT_MASK   0x00000030u
#define DWK_COMMIT_STATUS_CHANNEL_SHIFT 8u
#define DWK_COMMIT_STATUS_CHANNEL_MASK  0x00000F00u
#define DWK_COMMIT_STATUS_CHECKS_SHIFT  16u
#define DWK_COMMIT_STATUS_CHECKS_MASK   0x00FF0000u

#define DWK_RESULT_APPLIED           0u
#define DWK_RESULT_INVALID           1u
#define DWK_RESULT_START_LATE        2u
#define DWK_RESULT_NOT_READY         3u

/* Failed checks (COMMIT_STATUS[23:16]) */
#define DWK_CHECK_PILOT              (1u << 0)
#define DWK_CHECK_DATA               (1u << 1)
#define DWK_CHECK_SPACING            (1u << 2)
#define DWK_CHECK_K                  (1u << 3)
#define DWK_CHECK_RATE               (1u << 4)
#define DWK_CHECK_INTEGRATION        (1u << 5)
#define DWK_CHECK_COMMAND            (1u << 6)

/* ===========================================================================
 * Band block: channel and dump windows
 * =========================================================================== */
#define DWK_CHANNEL(c)               (0x800u + 0x40u * (c))
#define DWK_CH_STATUS                0x00u
#define DWK_CH_OVR_CARRIER           0x04u
#define DWK_CH_OVR_CODE              0x08u
#define DWK_CH_SLEW                  0x0Cu
#define DWK_CH_CARRIER               0x10u
#define DWK_CH_CODE_RATE             0x14u
#define DWK_CH_LOOP_STATUS           0x20u
#define DWK_CH_CARRIER_LOCK          0x24u
#define DWK_CH_CODE_LOCK             0x28u
#define DWK_CH_UPDATES               0x2Cu

#define DWK_CH_STATUS_STATE_SHIFT    0u
#define DWK_CH_STATUS_STATE_MASK     0x00000003u
#define DWK_CH_STATUS_CARRIER_LOCK   (1u << 4)
#define DWK_CH_STATUS_CODE_LOCK      (1u << 5)
#define DWK_CH_STATUS_SLEW           (1u << 8)
#define DWK_CH_STATUS_SEQ_SHIFT      16u
#define DWK_CH_STATUS_SEQ_MASK       0xFFFF0000u

#define DWK_STATE_IDLE               0u
#define DWK_STATE_ARMED              1u
#define DWK_STATE_RUN                2u

#define DWK_SLEW_COMMAND_MASK        0x00FFFFFFu
#define DWK_SLEW_PENDING             (1u << 24)
#define DWK_SLEW_ACTIVE              (1u << 25)

#define DWK_LOOP_STATUS_VE_SHIFT     0u
#define DWK_LOOP_STATUS_VE_MASK      0x000000FFu
#define DWK_LOOP_STATUS_VL_SHIFT     8u
#define DWK_LOOP_STATUS_VL_MASK      0x0000FF00u
#define DWK_LOOP_STATUS_JUMPS_SHIFT  16u
#define DWK_LOOP_STATUS_JUMPS_MASK   0xFFFF0000u
#define DWK_UPDATES_COUNT_SHIFT      0u
#define DWK_UPDATES_COUNT_MASK       0x0000FFFFu
#define DWK_UPDATES_CYCLES_SHIFT     16u
#define DWK_UPDATES_CYCLES_MASK      0xFFFF0000u

#define DWK_DUMP(c)                  (0x1000u + 0x80u * (c))
#define DWK_DUMP_WORD(w)             (4u * (w))
#define DWK_DUMP_STATUS              0u
#define DWK_DUMP_VE_I                1u
#define DWK_DUMP_VE_Q                2u
#define DWK_DUMP_E_I                 3u
#define DWK_DUMP_E_Q                 4u
#define DWK_DUMP_P_I                 5u
#define DWK_DUMP_P_Q                 6u
#define DWK_DUMP_L_I                 7u
#define DWK_DUMP_L_Q                 8u
#define DWK_DUMP_VL_I                9u
#define DWK_DUMP_VL_Q                10u
#define DWK_DUMP_DP_I                11u
#define DWK_DUMP_DP_Q                12u
#define DWK_DUMP_T_LO                13u
#define DWK_DUMP_T_HI                14u
#define DWK_DUMP_CARRIER             15u
#define DWK_DUMP_CODE                16u
#define DWK_DUMP_WORDS               17u

#define DWK_DUMP_STATUS_SEQ_MASK     0x0000FFFFu
#define DWK_DUMP_STATUS_K_SHIFT      16u
#define DWK_DUMP_STATUS_K_MASK       0x001F0000u
#define DWK_DUMP_STATUS_FIRST        (1u << 24)
#define DWK_DUMP_STATUS_LAST         (1u << 25)
#define DWK_DUMP_STATUS_SAT          (1u << 26)
#define DWK_DUMP_STATUS_SLEW         (1u << 27)
#define DWK_DUMP_STATUS_REF_DATA     (1u << 28)

/* ===========================================================================
 * Time and measurement registers (from DWK_TM_BASE)
 * =========================================================================== */
#define DWK_EPOCH_LO                 0x000u
#define DWK_EPOCH_HI                 0x004u
#define DWK_EPOCH_PERIOD             0x008u
#define DWK_EPOCH_CTRL               0x00Cu
#define DWK_EPOCH_SEQ                0x010u
#define DWK_MEAS_DATA                0x020u
#define DWK_MEAS_LEVEL               0x024u
#define DWK_MEAS_DROPS               0x028u
#define DWK_PPS_LO                   0x040u
#define DWK_PPS_HI                   0x044u
#define DWK_PPS_FRAC                 0x048u
#define DWK_PPS_WIDTH                0x04Cu
#define DWK_PPS_CTRL                 0x050u
#define DWK_PPS_RESIDUAL             0x054u
#define DWK_EVENT_LO                 0x060u
#define DWK_EVENT_HI                 0x064u
#define DWK_EVENT_PHASE              0x068u
#define DWK_EVENT_LEVEL              0x06Cu

#define DWK_EPOCH_CTRL_ARM           (1u << 0)
#define DWK_EPOCH_CTRL_STOP          (1u << 1)
#define DWK_EPOCH_CTRL_ACTIVE        (1u << 0)
#define DWK_EPOCH_PERIOD_MIN         128u
#define DWK_EPOCH_MARGIN             128u
#define DWK_MEAS_LEVEL_MASK          0x000003FFu
#define DWK_MEAS_FIFO_WORDS          512u
#define DWK_PPS_CTRL_ARM             (1u << 0)
#define DWK_PPS_CTRL_ARMED           (1u << 0)
#define DWK_PPS_MARGIN               2u
#define DWK_EVENT_PHASE_MASK         0x0000000Fu
#define DWK_EVENT_LEVEL_MASK         0x0000000Fu
#define DWK_START_MARGIN             16u

/* Measurement words: header H0 and record word R0 */
#define DWK_H0_MARK                  0xE5u
#define DWK_H0_MARK_MASK             0x000000FFu
#define DWK_H0_RECORDS_SHIFT         8u
#define DWK_H0_RECORDS_MASK          0x0000FF00u
#define DWK_H0_SEQ_SHIFT             16u
#define DWK_H0_SEQ_MASK              0xFFFF0000u
#define DWK_HEADER_WORDS             3u
#define DWK_RECORD_WORDS             5u

#define DWK_R0_CARRIER_LOCK          (1u << 0)
#define DWK_R0_CODE_LOCK             (1u << 1)
#define DWK_R0_STATE_SHIFT           4u
#define DWK_R0_STATE_MASK            0x00000030u
#define DWK_R0_CHANNEL_SHIFT         8u
#define DWK_R0_CHANNEL_MASK          0x00000F00u
#define DWK_R0_BAND                  (1u << 12)
#define DWK_R0_SEQ_SHIFT             16u
#define DWK_R0_SEQ_MASK              0xFFFF0000u
#define DWK_R1_CHIP_SHIFT            0u
#define DWK_R1_CHIP_MASK             0x00003FFFu
#define DWK_R1_EPOCHS_SHIFT          16u
#define DWK_R1_EPOCHS_MASK           0xFFFF0000u

/* ===========================================================================
 * Acquisition registers (offsets from DWK_ACQ_BASE)
 * =========================================================================== */
#define DWK_ACQ_STATUS               0x000u
#define DWK_ACQ_CMD                  0x004u
#define DWK_ACQ_SNAP_T0_LO           0x008u
#define DWK_ACQ_SNAP_T0_HI           0x00Cu
#define DWK_ACQ_JOB_CODE             0x020u
#define DWK_ACQ_JOB_TAPS             0x024u
#define DWK_ACQ_JOB_INIT             0x028u
#define DWK_ACQ_JOB_BASE             0x02Cu
#define DWK_ACQ_JOB_MODE             0x030u
#define DWK_ACQ_JOB_DOPPLER          0x034u
#define DWK_ACQ_JOB_STEP             0x038u
#define DWK_ACQ_JOB_BINS             0x03Cu
#define DWK_ACQ_JOB_HYP              0x040u
#define DWK_ACQ_JOB_THRESHOLD        0x044u
#define DWK_ACQ_JOB_TAG              0x048u
#define DWK_ACQ_RES_STATUS           0x060u
#define DWK_ACQ_RES_MAIN             0x064u
#define DWK_ACQ_RES_SECOND           0x068u
#define DWK_ACQ_RES_HYP              0x06Cu
#define DWK_ACQ_RES_SECOND_HYP       0x070u
#define DWK_ACQ_RES_T0_LO            0x074u
#define DWK_ACQ_RES_T0_HI            0x078u

#define DWK_ACQ_STATUS_JOBS_MASK     0x00000007u
#define DWK_ACQ_STATUS_RESULTS_SHIFT 4u
#define DWK_ACQ_STATUS_RESULTS_MASK  0x00000070u
#define DWK_ACQ_STATUS_BUSY          (1u << 8)
#define DWK_ACQ_STATUS_SNAP_VALID    (1u << 9)
#define DWK_ACQ_STATUS_SNAP_BAND     (1u << 10)
#define DWK_ACQ_CMD_PUSH             (1u << 0)
#define DWK_ACQ_CMD_ABORT            (1u << 1)
#define DWK_ACQ_CMD_POP              (1u << 2)
#define DWK_ACQ_MODE_BAND            (1u << 0)
#define DWK_ACQ_MODE_BOC             (1u << 4)
#define DWK_ACQ_MODE_REUSE           (1u << 8)
#define DWK_ACQ_MODE_SHIFT_SHIFT     12u
#define DWK_ACQ_MODE_SHIFT_MASK      0x0000F000u
#define DWK_ACQ_BINS_MASK            0x000000FFu
#define DWK_ACQ_HYP_FIRST_SHIFT      0u
#define DWK_ACQ_HYP_FIRST_MASK       0x00007FFFu
#define DWK_ACQ_HYP_COUNT_SHIFT      16u
#define DWK_ACQ_HYP_COUNT_MASK       0x7FFF0000u
#define DWK_ACQ_THRESHOLD_MASK       0x0000FFFFu
#define DWK_ACQ_TAG_MASK             0x0000FFFFu
#define DWK_ACQ_RES_VALID            (1u << 0)
#define DWK_ACQ_RES_DETECTED         (1u << 1)
#define DWK_ACQ_RES_ABORTED          (1u << 2)
#define DWK_ACQ_RES_BAND             (1u << 3)
#define DWK_ACQ_RES_BOC              (1u << 4)
#define DWK_ACQ_RES_TAG_SHIFT        16u
#define DWK_ACQ_RES_TAG_MASK         0xFFFF0000u
#define DWK_ACQ_RES_HYP_MASK         0x00007FFFu
#define DWK_ACQ_RES_QUARTER          (1u << 15)
#define DWK_ACQ_RES_BIN_SHIFT        16u
#define DWK_ACQ_RES_BIN_MASK         0x00FF0000u
#define DWK_ACQ_JOBS                 4u
#define DWK_ACQ_RESULTS              4u

/* ===========================================================================
 * Front-end histogram registers (offsets from DWK_FE_BASE)
 * =========================================================================== */
#define DWK_HIST_CTRL                0x000u
#define DWK_HIST_WINDOW              0x004u
#define DWK_HIST_STATUS              0x008u
#define DWK_HIST_COUNT(b, k)         (0x040u + 0x20u * (b) + 4u * (k))

#define DWK_HIST_CTRL_ENABLE         (1u << 0)
#define DWK_HIST_WINDOW_MASK         0x00FFFFFFu
#define DWK_HIST_STATUS_RUNNING      (1u << 0)
#define DWK_HIST_STATUS_WINDOWS_SHIFT 8u
#define DWK_HIST_STATUS_WINDOWS_MASK 0x0000FF00u
#define DWK_HIST_COUNT_MASK          0x01FFFFFFu
#define DWK_HIST_LEVELS              8u

/* ===========================================================================
 * Code SRAM control (offsets from DWK_CODE_CTRL_BASE(b)) and window
 * =========================================================================== */
#define DWK_CODE_STATUS              0x00u
#define DWK_CODE_SCRUB               0x04u
#define DWK_CODE_SCRUB_ADDR          0x08u
#define DWK_CODE_ECC_SINGLE          0x0Cu
#define DWK_CODE_ECC_SINGLE_ADDR     0x10u
#define DWK_CODE_ECC_DOUBLE          0x14u
#define DWK_CODE_ECC_DOUBLE_ADDR     0x18u
#define DWK_CODE_UNDERRUN            0x1Cu
#define DWK_CODE_CLEAR               0x20u

#define DWK_CODE_STATUS_READY        (1u << 0)
#define DWK_CODE_SCRUB_MASK          0x00FFFFFFu
#define DWK_CODE_ADDR_MASK           0x00000FFFu
#define DWK_CODE_COUNT_MASK          0x0000FFFFu
#define DWK_CODE_UNDERRUN_MASK       0x00FFFFFFu
#define DWK_CODE_CLEAR_SINGLE        (1u << 0)
#define DWK_CODE_CLEAR_DOUBLE        (1u << 1)
#define DWK_CODE_CLEAR_UNDERRUN      (1u << 2)
#define DWK_CODE_LOW(w)              (8u * (w))
#define DWK_CODE_HIGH(w)             (8u * (w) + 4u)
#define DWK_CODE_WORDS               4096u
#define DWK_CODE_MEMORY_MAX          10230u

#endif
