#ifndef DSC_REGS_H
#define DSC_REGS_H

#include <stdint.h>

/* byte offsets from the block's base address */
#define DSC_ID                    UINT32_C(0x000)
#define DSC_CONFIG                UINT32_C(0x004)
#define DSC_CTRL                  UINT32_C(0x008)
#define DSC_COMMIT                UINT32_C(0x00C)
#define DSC_STATUS                UINT32_C(0x010)
#define DSC_COMMIT_BLOCK          UINT32_C(0x014)
#define DSC_EPOCH                 UINT32_C(0x018)
#define DSC_HOP_COUNT             UINT32_C(0x01C)
#define DSC_IRQ_STATUS            UINT32_C(0x020)
#define DSC_IRQ_ENABLE            UINT32_C(0x024)

#define DSC_FE_CTRL               UINT32_C(0x100)
#define DSC_FE_SKEW               UINT32_C(0x104)
#define DSC_FE_IQ_XA              UINT32_C(0x108)
#define DSC_FE_IQ_XB              UINT32_C(0x10C)
#define DSC_FE_IQ_XC              UINT32_C(0x110)
#define DSC_FE_IQ_YA              UINT32_C(0x114)
#define DSC_FE_IQ_YB              UINT32_C(0x118)
#define DSC_FE_IQ_YC              UINT32_C(0x11C)
#define DSC_FE_AGC_TARGET         UINT32_C(0x120)
#define DSC_FE_GAIN_X             UINT32_C(0x124)
#define DSC_FE_GAIN_Y             UINT32_C(0x128)
#define DSC_FE_STAT_CTRL          UINT32_C(0x12C)

#define DSC_MON_CTRL              UINT32_C(0x150)
#define DSC_MON_LLR_GAIN          UINT32_C(0x154)
#define DSC_SEQ_CTRL              UINT32_C(0x160)
#define DSC_SEQ_CD                UINT32_C(0x164)
#define DSC_SEQ_TIMEOUT_A         UINT32_C(0x168)
#define DSC_SEQ_TIMEOUT_B         UINT32_C(0x16C)
#define DSC_SEQ_TIMEOUT_C         UINT32_C(0x170)
#define DSC_SEQ_TIMEOUT_D         UINT32_C(0x174)
#define DSC_SEQ_DWELL             UINT32_C(0x178)
#define DSC_SEQ_LOCK              UINT32_C(0x17C)

#define DSC_CD_VALUE              UINT32_C(0x180)
#define DSC_CD_SCALE              UINT32_C(0x184)
#define DSC_CD_DELTA              UINT32_C(0x188)
#define DSC_SEQ_LOL               UINT32_C(0x18C)

#define DSC_EQ_CTRL               UINT32_C(0x1A0)
#define DSC_EQ_STEP               UINT32_C(0x1A4)
#define DSC_EQ_CMA_RADIUS         UINT32_C(0x1A8)
#define DSC_EQ_DD_LEVEL           UINT32_C(0x1AC)
#define DSC_EQ_SING               UINT32_C(0x1B0)

#define DSC_FOE_CTRL              UINT32_C(0x1C0)
#define DSC_FOE_NCO               UINT32_C(0x1C4)
#define DSC_CPR_CTRL              UINT32_C(0x1D0)
#define DSC_DEMAP_CTRL            UINT32_C(0x1E0)
#define DSC_DEMAP_SCALE           UINT32_C(0x1E4)
#define DSC_DEMAP_LEVEL           UINT32_C(0x1E8)

#define DSC_FE_STAT_XII           UINT32_C(0x200)
#define DSC_FE_STAT_XQQ           UINT32_C(0x204)
#define DSC_FE_STAT_XIQ           UINT32_C(0x208)
#define DSC_FE_STAT_YII           UINT32_C(0x20C)
#define DSC_FE_STAT_YQQ           UINT32_C(0x210)
#define DSC_FE_STAT_YIQ           UINT32_C(0x214)
#define DSC_FE_STAT_COUNT         UINT32_C(0x218)
#define DSC_FE_POWER              UINT32_C(0x21C)
#define DSC_FE_GAIN               UINT32_C(0x220)
#define DSC_EQ_STATUS             UINT32_C(0x240)
#define DSC_EQ_REINIT_COUNT       UINT32_C(0x244)
#define DSC_EQ_SING_METRIC        UINT32_C(0x248)
#define DSC_FOE_ESTIMATE          UINT32_C(0x260)
#define DSC_FOE_FREQ              UINT32_C(0x264)
#define DSC_CPR_SLIP_COUNT        UINT32_C(0x270)
#define DSC_CPR_PHASE             UINT32_C(0x274)
#define DSC_MON_SNR               UINT32_C(0x2A0)
#define DSC_MON_EVM               UINT32_C(0x2A4)
#define DSC_MON_SCALE             UINT32_C(0x2A8)
#define DSC_MON_FREQ              UINT32_C(0x2AC)
#define DSC_MON_CD                UINT32_C(0x2B0)
#define DSC_MON_DGD               UINT32_C(0x2B4)
#define DSC_MON_PDL               UINT32_C(0x2B8)
#define DSC_MON_SLIP_COUNT        UINT32_C(0x2BC)
#define DSC_SEQ_STATE             UINT32_C(0x2C0)
#define DSC_SEQ_TIMEOUT_COUNT     UINT32_C(0x2C4)
#define DSC_SEQ_DELTA             UINT32_C(0x2C8)
#define DSC_SEQ_SWEEP_CD          UINT32_C(0x2CC)
#define DSC_SEQ_OWN_CD            UINT32_C(0x2D0)
#define DSC_SEQ_LOCK_WORDS        UINT32_C(0x2D4)
#define DSC_MON_LOL_COUNT         UINT32_C(0x2E0)
#define DSC_MON_TAP               UINT32_C(0x2E4)
#define DSC_MON_WINDOWS           UINT32_C(0x2E8)

#define DSC_EQ_TAP_ADDR           UINT32_C(0x300)
#define DSC_EQ_TAP_WRE            UINT32_C(0x304)
#define DSC_EQ_TAP_WIM            UINT32_C(0x308)
#define DSC_EQ_TAP_CMD            UINT32_C(0x30C)
#define DSC_EQ_TAP_RRE            UINT32_C(0x310)
#define DSC_EQ_TAP_RIM            UINT32_C(0x314)

/* reset values; CONFIG and CD_SCALE depend on the built P and N */
#define DSC_ID_RESET              UINT32_C(0x44534301)
#define DSC_CONFIG_RESET(p, n_log2) \
  ((((uint32_t)(n_log2) & UINT32_C(0xF)) << 16) | ((uint32_t)(p) & UINT32_C(0xFFFF)))
#define DSC_CTRL_RESET            UINT32_C(0)
#define DSC_COMMIT_RESET          UINT32_C(0)
#define DSC_STATUS_RESET          UINT32_C(0)
#define DSC_COMMIT_BLOCK_RESET    UINT32_C(0)
#define DSC_EPOCH_RESET           UINT32_C(0)
#define DSC_HOP_COUNT_RESET       UINT32_C(0)
#define DSC_IRQ_STATUS_RESET      UINT32_C(0)
#define DSC_IRQ_ENABLE_RESET      UINT32_C(0)

#define DSC_FE_CTRL_RESET         UINT32_C(0x00080600)
#define DSC_FE_SKEW_RESET         UINT32_C(0x00000000)
#define DSC_FE_IQ_XA_RESET        UINT32_C(0x00004000)
#define DSC_FE_IQ_XB_RESET        UINT32_C(0x00004000)
#define DSC_FE_IQ_XC_RESET        UINT32_C(0x00000000)
#define DSC_FE_IQ_YA_RESET        UINT32_C(0x00004000)
#define DSC_FE_IQ_YB_RESET        UINT32_C(0x00004000)
#define DSC_FE_IQ_YC_RESET        UINT32_C(0x00000000)
#define DSC_FE_AGC_TARGET_RESET   UINT32_C(0x10001000)
#define DSC_FE_GAIN_X_RESET       UINT32_C(0x00001000)
#define DSC_FE_GAIN_Y_RESET       UINT32_C(0x00001000)
#define DSC_FE_STAT_CTRL_RESET    UINT32_C(0x0000000A)

#define DSC_MON_CTRL_RESET        UINT32_C(0x0000000A)
#define DSC_MON_LLR_GAIN_RESET    UINT32_C(0x00CD0100)
#define DSC_SEQ_CTRL_RESET        UINT32_C(0x00000000)
#define DSC_SEQ_CD_RESET          UINT32_C(0x00000000)
#define DSC_SEQ_TIMEOUT_A_RESET   UINT32_C(0x006400C8)
#define DSC_SEQ_TIMEOUT_B_RESET   UINT32_C(0x05783E80)
#define DSC_SEQ_TIMEOUT_C_RESET   UINT32_C(0x06400C80)
#define DSC_SEQ_TIMEOUT_D_RESET   UINT32_C(0x00000320)
#define DSC_SEQ_DWELL_RESET       UINT32_C(0x019004B0)
#define DSC_SEQ_LOCK_RESET        UINT32_C(0x00026000)
#define DSC_SEQ_LOL_RESET         UINT32_C(0x00028000)

#define DSC_CD_VALUE_RESET        UINT32_C(0)
#define DSC_CD_SCALE_RESET_2048   UINT32_C(17622703)
#define DSC_CD_SCALE_RESET(n) \
  (DSC_CD_SCALE_RESET_2048 * (UINT32_C(2048) / (uint32_t)(n)) * (UINT32_C(2048) / (uint32_t)(n)))
#define DSC_CD_DELTA_RESET        UINT32_C(0)

#define DSC_EQ_CTRL_RESET         UINT32_C(0x00000001)
#define DSC_EQ_STEP_RESET         UINT32_C(0x00000403)
#define DSC_EQ_CMA_RADIUS_RESET   UINT32_C(0x00008000)
#define DSC_EQ_DD_LEVEL_RESET     UINT32_C(0x00000080)
#define DSC_EQ_SING_RESET         UINT32_C(0x00040400)

#define DSC_FOE_CTRL_RESET        UINT32_C(0x00000603)
#define DSC_FOE_NCO_RESET         UINT32_C(0x00000000)
#define DSC_CPR_CTRL_RESET        UINT32_C(0x00000003)
#define DSC_DEMAP_CTRL_RESET      UINT32_C(0x00000000)
#define DSC_DEMAP_SCALE_RESET     UINT32_C(0x00400040)
#define DSC_DEMAP_LEVEL_RESET     UINT32_C(0x00000040)

#define DSC_FE_STAT_XII_RESET     UINT32_C(0)
#define DSC_FE_STAT_XQQ_RESET     UINT32_C(0)
#define DSC_FE_STAT_XIQ_RESET     UINT32_C(0)
#define DSC_FE_STAT_YII_RESET     UINT32_C(0)
#define DSC_FE_STAT_YQQ_RESET     UINT32_C(0)
#define DSC_FE_STAT_YIQ_RESET     UINT32_C(0)
#define DSC_FE_STAT_COUNT_RESET   UINT32_C(0)
#define DSC_FE_POWER_RESET        UINT32_C(0)
#define DSC_FE_GAIN_RESET         UINT32_C(0x10001000)
#define DSC_EQ_STATUS_RESET       UINT32_C(0)
#define DSC_EQ_REINIT_COUNT_RESET UINT32_C(0)
#define DSC_EQ_SING_METRIC_RESET  UINT32_C(0)
#define DSC_FOE_ESTIMATE_RESET    UINT32_C(0)
#define DSC_FOE_FREQ_RESET        UINT32_C(0)
#define DSC_CPR_SLIP_COUNT_RESET  UINT32_C(0)
#define DSC_CPR_PHASE_RESET       UINT32_C(0)
#define DSC_EQ_TAP_ADDR_RESET     UINT32_C(0)
#define DSC_EQ_TAP_WRE_RESET      UINT32_C(0)
#define DSC_EQ_TAP_WIM_RESET      UINT32_C(0)
#define DSC_EQ_TAP_CMD_RESET      UINT32_C(0)
#define DSC_EQ_TAP_RRE_RESET      UINT32_C(0)
#define DSC_EQ_TAP_RIM_RESET      UINT32_C(0)

/* fields: a field is (value & MASK) >> SHIFT, with MASK in place */
#define DSC_CONFIG_P_SHIFT               0
#define DSC_CONFIG_P_MASK                UINT32_C(0x0000FFFF)
#define DSC_CONFIG_LOG2N_SHIFT           16
#define DSC_CONFIG_LOG2N_MASK            UINT32_C(0x000F0000)

#define DSC_CTRL_SRST_SHIFT              0
#define DSC_CTRL_SRST_MASK               UINT32_C(0x00000001)

#define DSC_COMMIT_GO_SHIFT              0
#define DSC_COMMIT_GO_MASK               UINT32_C(0x00000001)

#define DSC_STATUS_PENDING_SHIFT         0
#define DSC_STATUS_PENDING_MASK          UINT32_C(0x00000001)
#define DSC_STATUS_BUSY_SHIFT            1
#define DSC_STATUS_BUSY_MASK             UINT32_C(0x00000002)
#define DSC_STATUS_SRST_ACTIVE_SHIFT     2
#define DSC_STATUS_SRST_ACTIVE_MASK      UINT32_C(0x00000004)
#define DSC_STATUS_SRST_APPLIED_SHIFT    3
#define DSC_STATUS_SRST_APPLIED_MASK     UINT32_C(0x00000008)

#define DSC_EPOCH_EPOCH_SHIFT            0
#define DSC_EPOCH_EPOCH_MASK             UINT32_C(0x00000003)

/* IRQ_STATUS and IRQ_ENABLE share the event bits */
#define DSC_IRQ_COMMIT_DONE_SHIFT        0
#define DSC_IRQ_COMMIT_DONE_MASK         UINT32_C(0x00000001)
#define DSC_IRQ_STAT_DONE_SHIFT          1
#define DSC_IRQ_STAT_DONE_MASK           UINT32_C(0x00000002)
#define DSC_IRQ_EQ_REINIT_SHIFT          2
#define DSC_IRQ_EQ_REINIT_MASK           UINT32_C(0x00000004)
#define DSC_IRQ_CPR_SLIP_SHIFT           3
#define DSC_IRQ_CPR_SLIP_MASK            UINT32_C(0x00000008)
#define DSC_IRQ_SEQ_TIMEOUT_SHIFT        6
#define DSC_IRQ_SEQ_TIMEOUT_MASK         UINT32_C(0x00000040)
#define DSC_IRQ_LOSS_OF_LOCK_SHIFT       7
#define DSC_IRQ_LOSS_OF_LOCK_MASK        UINT32_C(0x00000080)
#define DSC_IRQ_ALL_MASK                 UINT32_C(0x000000CF)

#define DSC_FE_CTRL_DC_EN_SHIFT          0
#define DSC_FE_CTRL_DC_EN_MASK           UINT32_C(0x00000001)
#define DSC_FE_CTRL_SKEW_EN_SHIFT        1
#define DSC_FE_CTRL_SKEW_EN_MASK         UINT32_C(0x00000002)
#define DSC_FE_CTRL_IQ_EN_SHIFT          2
#define DSC_FE_CTRL_IQ_EN_MASK           UINT32_C(0x00000004)
#define DSC_FE_CTRL_AGC_EN_SHIFT         3
#define DSC_FE_CTRL_AGC_EN_MASK          UINT32_C(0x00000008)
#define DSC_FE_CTRL_DC_SHIFT_SHIFT       8
#define DSC_FE_CTRL_DC_SHIFT_MASK        UINT32_C(0x00000F00)
#define DSC_FE_CTRL_AGC_SHIFT_SHIFT      16
#define DSC_FE_CTRL_AGC_SHIFT_MASK       UINT32_C(0x000F0000)

/* lane delays, signed 6 bits in 1/32 sample */
#define DSC_FE_SKEW_XI_SHIFT             0
#define DSC_FE_SKEW_XI_MASK              UINT32_C(0x0000003F)
#define DSC_FE_SKEW_XQ_SHIFT             8
#define DSC_FE_SKEW_XQ_MASK              UINT32_C(0x00003F00)
#define DSC_FE_SKEW_YI_SHIFT             16
#define DSC_FE_SKEW_YI_MASK              UINT32_C(0x003F0000)
#define DSC_FE_SKEW_YQ_SHIFT             24
#define DSC_FE_SKEW_YQ_MASK              UINT32_C(0x3F000000)

/* single-field registers: the field is the implemented bits, from bit 0 */
#define DSC_COMMIT_BLOCK_MASK            UINT32_C(0xFFFFFFFF)
#define DSC_HOP_COUNT_MASK               UINT32_C(0xFFFFFFFF)
#define DSC_FE_IQ_XA_MASK                UINT32_C(0x0000FFFF)
#define DSC_FE_IQ_XB_MASK                UINT32_C(0x0000FFFF)
#define DSC_FE_IQ_XC_MASK                UINT32_C(0x0000FFFF)
#define DSC_FE_IQ_YA_MASK                UINT32_C(0x0000FFFF)
#define DSC_FE_IQ_YB_MASK                UINT32_C(0x0000FFFF)
#define DSC_FE_IQ_YC_MASK                UINT32_C(0x0000FFFF)
#define DSC_FE_GAIN_X_MASK               UINT32_C(0x0000FFFF)
#define DSC_FE_GAIN_Y_MASK               UINT32_C(0x0000FFFF)
#define DSC_CD_VALUE_MASK                UINT32_C(0x0003FFFF)
#define DSC_CD_SCALE_MASK                UINT32_C(0xFFFFFFFF)
#define DSC_CD_DELTA_MASK                UINT32_C(0x00000FFF)
#define DSC_EQ_CMA_RADIUS_MASK           UINT32_C(0x0000FFFF)
#define DSC_EQ_DD_LEVEL_MASK             UINT32_C(0x000001FF)
#define DSC_EQ_REINIT_COUNT_MASK         UINT32_C(0x0000FFFF)
#define DSC_EQ_SING_METRIC_MASK          UINT32_C(0x07FFFFFF)
#define DSC_EQ_TAP_ADDR_MASK             UINT32_C(0x0000003F)
#define DSC_EQ_TAP_WRE_MASK              UINT32_C(0x00FFFFFF)
#define DSC_EQ_TAP_WIM_MASK              UINT32_C(0x00FFFFFF)
#define DSC_EQ_TAP_RRE_MASK              UINT32_C(0x00FFFFFF)
#define DSC_EQ_TAP_RIM_MASK              UINT32_C(0x00FFFFFF)

/* signed fields: CD_VALUE 18 bits, CD_DELTA 12 bits, FE_IQ_* 16 bits, read back without sign extension */
#define DSC_FE_IQ_ONE                    UINT32_C(0x4000)
#define DSC_FE_GAIN_ONE                  UINT32_C(0x1000)

#define DSC_FE_AGC_TARGET_X_SHIFT        0
#define DSC_FE_AGC_TARGET_X_MASK         UINT32_C(0x0000FFFF)
#define DSC_FE_AGC_TARGET_Y_SHIFT        16
#define DSC_FE_AGC_TARGET_Y_MASK         UINT32_C(0xFFFF0000)

#define DSC_FE_STAT_CTRL_WINDOW_SHIFT    0
#define DSC_FE_STAT_CTRL_WINDOW_MASK     UINT32_C(0x0000001F)

#define DSC_FE_STAT_COUNT_COUNT_SHIFT    0
#define DSC_FE_STAT_COUNT_COUNT_MASK     UINT32_C(0x0000FFFF)

#define DSC_FE_POWER_X_SHIFT             0
#define DSC_FE_POWER_X_MASK              UINT32_C(0x0000FFFF)
#define DSC_FE_POWER_Y_SHIFT             16
#define DSC_FE_POWER_Y_MASK              UINT32_C(0xFFFF0000)

/* gain in use, in the units of FE_GAIN_X */
#define DSC_FE_GAIN_USED_X_SHIFT         0
#define DSC_FE_GAIN_USED_X_MASK          UINT32_C(0x0000FFFF)
#define DSC_FE_GAIN_USED_Y_SHIFT         16
#define DSC_FE_GAIN_USED_Y_MASK          UINT32_C(0xFFFF0000)

#define DSC_EQ_CTRL_MODE_SHIFT           0
#define DSC_EQ_CTRL_MODE_MASK            UINT32_C(0x00000003)
#define DSC_EQ_MODE_HOLD                 UINT32_C(0)
#define DSC_EQ_MODE_CMA                  UINT32_C(1)
#define DSC_EQ_MODE_DD                   UINT32_C(2)

#define DSC_EQ_STEP_MU_CMA_SHIFT         0
#define DSC_EQ_STEP_MU_CMA_MASK          UINT32_C(0x0000001F)
#define DSC_EQ_STEP_MU_DD_SHIFT          8
#define DSC_EQ_STEP_MU_DD_MASK           UINT32_C(0x00001F00)

#define DSC_EQ_SING_THRESHOLD_SHIFT      0
#define DSC_EQ_SING_THRESHOLD_MASK       UINT32_C(0x0000FFFF)
#define DSC_EQ_SING_PERIOD_SHIFT         16
#define DSC_EQ_SING_PERIOD_MASK          UINT32_C(0x00FF0000)

#define DSC_EQ_STATUS_MODE_SHIFT         0
#define DSC_EQ_STATUS_MODE_MASK          UINT32_C(0x00000003)
#define DSC_EQ_STATUS_CMA_FORCED_SHIFT   2
#define DSC_EQ_STATUS_CMA_FORCED_MASK    UINT32_C(0x00000004)
#define DSC_EQ_STATUS_TAP_BUSY_SHIFT     3
#define DSC_EQ_STATUS_TAP_BUSY_MASK      UINT32_C(0x00000008)

#define DSC_EQ_TAP_CMD_WRITE_SHIFT       0
#define DSC_EQ_TAP_CMD_WRITE_MASK        UINT32_C(0x00000001)
#define DSC_EQ_TAP_CMD_SNAP_SHIFT        1
#define DSC_EQ_TAP_CMD_SNAP_MASK         UINT32_C(0x00000002)
#define DSC_EQ_TAP_CMD_INIT_SHIFT        2
#define DSC_EQ_TAP_CMD_INIT_MASK         UINT32_C(0x00000004)

#define DSC_FOE_CTRL_TRACK_SHIFT         0
#define DSC_FOE_CTRL_TRACK_MASK          UINT32_C(0x00000001)
#define DSC_FOE_CTRL_PRELOAD_SHIFT       1
#define DSC_FOE_CTRL_PRELOAD_MASK        UINT32_C(0x00000002)
#define DSC_FOE_CTRL_AVG_SHIFT           8
#define DSC_FOE_CTRL_AVG_MASK            UINT32_C(0x00000F00)

/* signed 20 bits in 2^-20 turn per symbol, read back without sign extension */
#define DSC_FOE_NCO_FREQ_SHIFT           0
#define DSC_FOE_NCO_FREQ_MASK            UINT32_C(0x000FFFFF)

#define DSC_FOE_ESTIMATE_VALUE_SHIFT     0
#define DSC_FOE_ESTIMATE_VALUE_MASK      UINT32_C(0x000FFFFF)
#define DSC_FOE_ESTIMATE_MADE_SHIFT      31
#define DSC_FOE_ESTIMATE_MADE_MASK       UINT32_C(0x80000000)
#define DSC_FOE_FREQ_FREQ_SHIFT          0
#define DSC_FOE_FREQ_FREQ_MASK           UINT32_C(0x000FFFFF)

#define DSC_CPR_CTRL_TRACK_SHIFT_SHIFT   0
#define DSC_CPR_CTRL_TRACK_SHIFT_MASK    UINT32_C(0x0000000F)

#define DSC_CPR_SLIP_COUNT_X_SHIFT       0
#define DSC_CPR_SLIP_COUNT_X_MASK        UINT32_C(0x0000FFFF)
#define DSC_CPR_SLIP_COUNT_Y_SHIFT       16
#define DSC_CPR_SLIP_COUNT_Y_MASK        UINT32_C(0xFFFF0000)
#define DSC_CPR_PHASE_X_SHIFT            0
#define DSC_CPR_PHASE_X_MASK             UINT32_C(0x00003FFF)
#define DSC_CPR_PHASE_Y_SHIFT            16
#define DSC_CPR_PHASE_Y_MASK             UINT32_C(0x3FFF0000)

#define DSC_DEMAP_CTRL_FORMAT_SHIFT      0
#define DSC_DEMAP_CTRL_FORMAT_MASK       UINT32_C(0x00000001)
#define DSC_DEMAP_FORMAT_QPSK            UINT32_C(0)
#define DSC_DEMAP_FORMAT_16QAM           UINT32_C(1)
#define DSC_DEMAP_CTRL_DIFF_SHIFT        1
#define DSC_DEMAP_CTRL_DIFF_MASK         UINT32_C(0x00000002)

/* 1.0 = 1024 */
#define DSC_DEMAP_SCALE_X_SHIFT          0
#define DSC_DEMAP_SCALE_X_MASK           UINT32_C(0x00000FFF)
#define DSC_DEMAP_SCALE_Y_SHIFT          16
#define DSC_DEMAP_SCALE_Y_MASK           UINT32_C(0x0FFF0000)

#define DSC_DEMAP_LEVEL_D_SHIFT          0
#define DSC_DEMAP_LEVEL_D_MASK           UINT32_C(0x000001FF)

/* monitor and sequencer; status words other than the counters change only on ticks */
#define DSC_MON_CTRL_WINDOW_SHIFT        0
#define DSC_MON_CTRL_WINDOW_MASK         UINT32_C(0x0000001F)
#define DSC_MON_LLR_GAIN_QPSK_SHIFT      0
#define DSC_MON_LLR_GAIN_QPSK_MASK       UINT32_C(0x0000FFFF)
#define DSC_MON_LLR_GAIN_QAM16_SHIFT     16
#define DSC_MON_LLR_GAIN_QAM16_MASK      UINT32_C(0xFFFF0000)
#define DSC_MON_X_SHIFT                  0
#define DSC_MON_X_MASK                   UINT32_C(0x0000FFFF)
#define DSC_MON_Y_SHIFT                  16
#define DSC_MON_Y_MASK                   UINT32_C(0xFFFF0000)
#define DSC_MON_SCALE_X_MASK             UINT32_C(0x00000FFF)
#define DSC_MON_SCALE_Y_MASK             UINT32_C(0x0FFF0000)
#define DSC_MON_FREQ_OFFSET_MASK         UINT32_C(0x001FFFFF)
#define DSC_MON_FREQ_VALID_MASK          UINT32_C(0x80000000)
#define DSC_MON_TAP_RE_SHIFT             0
#define DSC_MON_TAP_RE_MASK              UINT32_C(0x00000FFF)
#define DSC_MON_TAP_IM_SHIFT             12
#define DSC_MON_TAP_IM_MASK              UINT32_C(0x00FFF000)
#define DSC_MON_TAP_INDEX_SHIFT          24
#define DSC_MON_TAP_INDEX_MASK           UINT32_C(0x3F000000)

#define DSC_SEQ_CTRL_ENABLE_MASK         UINT32_C(0x00000001)
#define DSC_SEQ_CTRL_CD_PROV_MASK        UINT32_C(0x00000002)
#define DSC_SEQ_CTRL_FALLBACK_MASK       UINT32_C(0x00000004)
#define DSC_SEQ_CTRL_SCALE_AUTO_MASK     UINT32_C(0x00000008)
#define DSC_SEQ_LOCK_EVM_MASK            UINT32_C(0x0000FFFF)
#define DSC_SEQ_LOCK_WINDOWS_SHIFT       16
#define DSC_SEQ_LOCK_WINDOWS_MASK        UINT32_C(0x00FF0000)
#define DSC_SEQ_LOCK_SLIPS_SHIFT         24
#define DSC_SEQ_LOCK_SLIPS_MASK          UINT32_C(0xFF000000)
#define DSC_SEQ_STATE_CODE_MASK          UINT32_C(0x0000000F)
#define DSC_SEQ_STATE_FALLBACK_MASK      UINT32_C(0x00000010)
#define DSC_SEQ_STATE_SETTLED_MASK       UINT32_C(0x00000020)
#define DSC_SEQ_STATE_HOLD_MASK          UINT32_C(0x00000040)
#define DSC_SEQ_STATE_IN_FORCE_MASK      UINT32_C(0x00000080)
#define DSC_SEQ_IDLE                     UINT32_C(0)
#define DSC_SEQ_COARSE                   UINT32_C(1)
#define DSC_SEQ_CD_SET                   UINT32_C(2)
#define DSC_SEQ_SWEEP                    UINT32_C(3)
#define DSC_SEQ_CLOCK                    UINT32_C(4)
#define DSC_SEQ_CMA                      UINT32_C(5)
#define DSC_SEQ_DD                       UINT32_C(6)
#define DSC_SEQ_CARRIER                  UINT32_C(7)
#define DSC_SEQ_TRACK                    UINT32_C(8)

#endif
