`ifndef DSC_REGS_VH
`define DSC_REGS_VH

// control and status
`define DSC_ADDR_ID           12'h000
`define DSC_ADDR_CONFIG       12'h004
`define DSC_ADDR_CTRL         12'h008
`define DSC_ADDR_COMMIT       12'h00C
`define DSC_ADDR_STATUS       12'h010
`define DSC_ADDR_COMMIT_BLOCK 12'h014
`define DSC_ADDR_EPOCH        12'h018
`define DSC_ADDR_HOP_COUNT    12'h01C
`define DSC_ADDR_IRQ_STATUS   12'h020
`define DSC_ADDR_IRQ_ENABLE   12'h024

`define DSC_ID_VALUE          32'h4453_4302

// windows
`define DSC_CFG_BASE          12'h100
`define DSC_STAT_BASE         12'h200
`define DSC_DIRECT_BASE       12'h300

// direct datapath access
`define DSC_ADDR_EQ_TAP_ADDR  12'h300
`define DSC_ADDR_EQ_TAP_WRE   12'h304
`define DSC_ADDR_EQ_TAP_WIM   12'h308
`define DSC_ADDR_EQ_TAP_CMD   12'h30C
`define DSC_ADDR_EQ_TAP_RRE   12'h310
`define DSC_ADDR_EQ_TAP_RIM   12'h314

// shadow register index: address = DSC_CFG_BASE + 4 * index
`define DSC_CFG_FE_CTRL        0
`define DSC_CFG_FE_SKEW        1
`define DSC_CFG_FE_IQ_XA       2
`define DSC_CFG_FE_IQ_XB       3
`define DSC_CFG_FE_IQ_XC       4
`define DSC_CFG_FE_IQ_YA       5
`define DSC_CFG_FE_IQ_YB       6
`define DSC_CFG_FE_IQ_YC       7
`define DSC_CFG_FE_AGC_TARGET  8
`define DSC_CFG_FE_GAIN_X      9
`define DSC_CFG_FE_GAIN_Y      10
`define DSC_CFG_FE_STAT_CTRL   11
`define DSC_CFG_TONE_CTRL      12
`define DSC_CFG_TIMING_CTRL    13
`define DSC_CFG_TIMING_LOCK    14
`define DSC_CFG_CDEST_CTRL     15
`define DSC_CFG_CDEST_COARSE   16
`define DSC_CFG_CDEST_FINE     17
`define DSC_CFG_CDEST_CENTER   18
`define DSC_CFG_MON_CTRL       20
`define DSC_CFG_MON_LLR_GAIN   21
`define DSC_CFG_SEQ_CTRL       24
`define DSC_CFG_SEQ_CD         25
`define DSC_CFG_SEQ_TIMEOUT_A  26
`define DSC_CFG_SEQ_TIMEOUT_B  27
`define DSC_CFG_SEQ_TIMEOUT_C  28
`define DSC_CFG_SEQ_TIMEOUT_D  29
`define DSC_CFG_SEQ_DWELL      30
`define DSC_CFG_SEQ_LOCK       31
`define DSC_CFG_CD_VALUE       32
`define DSC_CFG_CD_SCALE       33
`define DSC_CFG_CD_DELTA       34
`define DSC_CFG_SEQ_LOL        35
`define DSC_CFG_EQ_CTRL        40
`define DSC_CFG_EQ_STEP        41
`define DSC_CFG_EQ_CMA_RADIUS  42
`define DSC_CFG_EQ_DD_LEVEL    43
`define DSC_CFG_EQ_SING        44
`define DSC_CFG_FOE_CTRL        48
`define DSC_CFG_FOE_NCO         49
`define DSC_CFG_CPR_CTRL        52
`define DSC_CFG_DEMAP_CTRL      56
`define DSC_CFG_DEMAP_SCALE     57
`define DSC_CFG_DEMAP_LEVEL     58

// status index: address = DSC_STAT_BASE + 4 * index
`define DSC_STAT_FE_XII        0
`define DSC_STAT_FE_XQQ        1
`define DSC_STAT_FE_XIQ        2
`define DSC_STAT_FE_YII        3
`define DSC_STAT_FE_YQQ        4
`define DSC_STAT_FE_YIQ        5
`define DSC_STAT_FE_COUNT      6
`define DSC_STAT_FE_POWER      7
`define DSC_STAT_FE_GAIN       8
`define DSC_STAT_EQ_STATUS     16
`define DSC_STAT_EQ_REINIT_COUNT 17
`define DSC_STAT_EQ_SING_METRIC 18
`define DSC_STAT_FOE_ESTIMATE    24
`define DSC_STAT_FOE_FREQ        25
`define DSC_STAT_CPR_SLIP_COUNT  28
`define DSC_STAT_CPR_PHASE       29
`define DSC_STAT_TONE_DELTA      32
`define DSC_STAT_TONE_POWER      33
`define DSC_STAT_TIMING_STATUS   34
`define DSC_STAT_TIMING_FREQ     35
`define DSC_STAT_TIMING_STEPS    36
`define DSC_STAT_CDEST_STATUS    37
`define DSC_STAT_CDEST_RESULT    38
`define DSC_STAT_CDEST_COST      39
`define DSC_STAT_MON_SNR         40
`define DSC_STAT_MON_EVM         41
`define DSC_STAT_MON_SCALE       42
`define DSC_STAT_MON_FREQ        43
`define DSC_STAT_MON_CD          44
`define DSC_STAT_MON_DGD         45
`define DSC_STAT_MON_PDL         46
`define DSC_STAT_MON_SLIP_COUNT  47
`define DSC_STAT_SEQ_STATE       48
`define DSC_STAT_SEQ_TIMEOUT_COUNT 49
`define DSC_STAT_SEQ_DELTA       50
`define DSC_STAT_SEQ_SWEEP_CD    51
`define DSC_STAT_SEQ_OWN_CD      52
`define DSC_STAT_SEQ_LOCK_WORDS  53
`define DSC_STAT_MON_LOL_COUNT   56
`define DSC_STAT_MON_TAP         57
`define DSC_STAT_MON_WINDOWS     58

// events
`define DSC_EVT_COMMIT_DONE    0
`define DSC_EVT_STAT_DONE      1
`define DSC_EVT_EQ_REINIT      2
`define DSC_EVT_CPR_SLIP       3
`define DSC_EVT_TIMING_LOCK    4
`define DSC_EVT_CDEST_DONE     5
`define DSC_EVT_SEQ_TIMEOUT    6
`define DSC_EVT_LOSS_OF_LOCK   7

// field positions
`define DSC_FE_CTRL_DC_EN      0
`define DSC_FE_CTRL_SKEW_EN    1
`define DSC_FE_CTRL_IQ_EN      2
`define DSC_FE_CTRL_AGC_EN     3
`define DSC_FE_CTRL_DC_SHIFT   11:8
`define DSC_FE_CTRL_AGC_SHIFT  19:16

// cd scale reset at N = 2048: lambda^2 fs^2 / (2 c N^2) per ps/nm in 2^-52 turn/bin^2
`define DSC_CD_SCALE_2048      32'd17622703

// control register fields
`define DSC_ID_VERSION         7:0
`define DSC_ID_BLOCK           31:8
`define DSC_CONFIG_P           15:0
`define DSC_CONFIG_LOG2N       19:16
`define DSC_CTRL_SRST          0
`define DSC_COMMIT_GO          0
`define DSC_STATUS_PENDING     0
`define DSC_STATUS_BUSY        1
`define DSC_STATUS_SRST_ACTIVE 2
`define DSC_STATUS_SRST_APPLIED 3
`define DSC_EPOCH_EPOCH        1:0

// implemented interrupt bits
`define DSC_EVT_MASK           8'hFF

// shadow registers: writable bits and reset values
`define DSC_FE_CTRL_MASK          32'h000F_0F0F
`define DSC_FE_CTRL_RESET         32'h0008_0600
`define DSC_FE_SKEW_MASK          32'h3F3F_3F3F
`define DSC_FE_SKEW_RESET         32'h0000_0000
`define DSC_FE_IQ_XA_MASK         32'h0000_FFFF
`define DSC_FE_IQ_XA_RESET        32'h0000_4000
`define DSC_FE_IQ_XB_MASK         32'h0000_FFFF
`define DSC_FE_IQ_XB_RESET        32'h0000_4000
`define DSC_FE_IQ_XC_MASK         32'h0000_FFFF
`define DSC_FE_IQ_XC_RESET        32'h0000_0000
`define DSC_FE_IQ_YA_MASK         32'h0000_FFFF
`define DSC_FE_IQ_YA_RESET        32'h0000_4000
`define DSC_FE_IQ_YB_MASK         32'h0000_FFFF
`define DSC_FE_IQ_YB_RESET        32'h0000_4000
`define DSC_FE_IQ_YC_MASK         32'h0000_FFFF
`define DSC_FE_IQ_YC_RESET        32'h0000_0000
`define DSC_FE_AGC_TARGET_MASK    32'hFFFF_FFFF
`define DSC_FE_AGC_TARGET_RESET   32'h1000_1000
`define DSC_FE_GAIN_X_MASK        32'h0000_FFFF
`define DSC_FE_GAIN_X_RESET       32'h0000_1000
`define DSC_FE_GAIN_Y_MASK        32'h0000_FFFF
`define DSC_FE_GAIN_Y_RESET       32'h0000_1000
`define DSC_FE_STAT_CTRL_MASK     32'h0000_001F
`define DSC_FE_STAT_CTRL_RESET    32'h0000_000A
`define DSC_CD_VALUE_MASK         32'h0003_FFFF
`define DSC_CD_VALUE_RESET        32'h0000_0000
`define DSC_CD_SCALE_MASK         32'hFFFF_FFFF
`define DSC_CD_DELTA_MASK         32'h0000_0FFF
`define DSC_CD_DELTA_RESET        32'h0000_0000
`define DSC_EQ_CTRL_MASK          32'h0000_0007
`define DSC_EQ_CTRL_RESET         32'h0000_0001
`define DSC_EQ_STEP_MASK          32'h001F_1F1F
`define DSC_EQ_STEP_LEAK_RESET    16
`define DSC_EQ_STEP_RESET         (32'h0000_0203 | (`DSC_EQ_STEP_LEAK_RESET << 16))
`define DSC_EQ_CMA_RADIUS_MASK    32'h0000_FFFF
`define DSC_EQ_CMA_RADIUS_RESET   32'h0000_0000
`define DSC_EQ_CMA_RADIUS_QPSK    32'h0000_8000
`define DSC_EQ_CMA_RADIUS_16QAM   32'h0000_A786
`define DSC_EQ_DD_LEVEL_MASK      32'h0000_01FF
`define DSC_EQ_DD_LEVEL_RESET     32'h0000_0000
`define DSC_EQ_DD_LEVEL_QPSK      32'h0000_0080
`define DSC_EQ_DD_LEVEL_16QAM     32'h0000_0039
`define DSC_EQ_SING_MASK          32'h00FF_FFFF
`define DSC_EQ_SING_RESET         32'h0004_0400
`define DSC_FOE_CTRL_MASK          32'h0000_FF03
`define DSC_FOE_CTRL_RESET         32'h0000_4903
`define DSC_FOE_NCO_MASK           32'h000F_FFFF
`define DSC_FOE_NCO_RESET          32'h0000_0000
`define DSC_CPR_CTRL_MASK          32'h0000_03FF
`define DSC_CPR_CTRL_RESET         32'h0000_0203
`define DSC_DEMAP_CTRL_MASK        32'h0000_0003
`define DSC_DEMAP_CTRL_RESET       32'h0000_0000
`define DSC_DEMAP_SCALE_MASK       32'h0FFF_0FFF
`define DSC_DEMAP_SCALE_RESET      32'h0040_0040
`define DSC_DEMAP_LEVEL_MASK       32'h0000_01FF
`define DSC_DEMAP_LEVEL_RESET      32'h0000_0000
`define DSC_DEMAP_LEVEL_QPSK       32'h0000_0040
`define DSC_DEMAP_LEVEL_16QAM      32'h0000_0039
`define DSC_MON_CTRL_MASK          32'h0000_001F
`define DSC_MON_CTRL_RESET         32'h0000_000A
`define DSC_MON_LLR_GAIN_MASK      32'hFFFF_FFFF
`define DSC_MON_LLR_GAIN_RESET     32'h00CD_0100
`define DSC_SEQ_CTRL_MASK          32'h0000_000F
`define DSC_SEQ_CTRL_RESET         32'h0000_0000
`define DSC_SEQ_CD_MASK            32'h0003_FFFF
`define DSC_SEQ_CD_RESET           32'h0000_0000
`define DSC_SEQ_TIMEOUT_A_MASK     32'hFFFF_FFFF
`define DSC_SEQ_TIMEOUT_A_RESET    32'h0064_0190
`define DSC_SEQ_TIMEOUT_B_MASK     32'hFFFF_FFFF
`define DSC_SEQ_TIMEOUT_B_RESET    32'h0578_3E80
`define DSC_SEQ_TIMEOUT_C_MASK     32'hFFFF_FFFF
`define DSC_SEQ_TIMEOUT_C_RESET    32'h0640_0C80
`define DSC_SEQ_TIMEOUT_D_MASK     32'h0000_FFFF
`define DSC_SEQ_TIMEOUT_D_RESET    32'h0000_0320
`define DSC_SEQ_DWELL_MASK         32'hFFFF_FFFF
`define DSC_SEQ_DWELL_RESET        32'h0190_04B0
`define DSC_SEQ_LOCK_MASK          32'hFFFF_FFFF
`define DSC_SEQ_LOCK_RESET         32'h0002_6000
`define DSC_SEQ_LOL_MASK           32'h00FF_FFFF
`define DSC_SEQ_LOL_RESET          32'h0002_8000

// acquisition registers; where two resets exist, _2048 is for N = 2048 and
// _256 for every smaller N
`define DSC_TONE_CTRL_MASK           32'h000F_3F3F
`define DSC_TONE_CTRL_RESET_2048     32'h0008_3308
`define DSC_TONE_CTRL_RESET_256      32'h0006_0601
`define DSC_TIMING_CTRL_MASK         32'h000F_FF01
`define DSC_TIMING_CTRL_RESET_2048   32'h0005_A600
`define DSC_TIMING_CTRL_RESET_256    32'h0008_C500
`define DSC_TIMING_LOCK_MASK         32'h00FF_FFFF
`define DSC_TIMING_LOCK_RESET_2048   32'h0010_1000
`define DSC_TIMING_LOCK_RESET_256    32'h0010_4000
`define DSC_CDEST_CTRL_MASK          32'h1F1F_773F
`define DSC_CDEST_CTRL_RESET_2048    32'h0907_7702
`define DSC_CDEST_CTRL_RESET_256     32'h0605_7702
`define DSC_CDEST_COARSE_MASK        32'h00FF_FFFF
`define DSC_CDEST_COARSE_RESET_2048  32'h0005_1388
`define DSC_CDEST_COARSE_RESET_256   32'h0002_09C4
`define DSC_CDEST_FINE_MASK          32'h00FF_FFFF
`define DSC_CDEST_FINE_RESET         32'h000C_00FA
`define DSC_CDEST_CENTER_MASK        32'h0003_FFFF
`define DSC_CDEST_CENTER_RESET       32'h0000_0000

// shadow fields
`define DSC_FE_SKEW_XI         5:0
`define DSC_FE_SKEW_XQ         13:8
`define DSC_FE_SKEW_YI         21:16
`define DSC_FE_SKEW_YQ         29:24
`define DSC_FE_AGC_TARGET_X    15:0
`define DSC_FE_AGC_TARGET_Y    31:16
`define DSC_FE_STAT_CTRL_WINDOW 4:0
`define DSC_CD_VALUE_VALUE     17:0
`define DSC_CD_DELTA_DELTA     11:0
`define DSC_EQ_CTRL_MODE       1:0
`define DSC_EQ_CTRL_QAM_DD     2
`define DSC_EQ_STEP_MU_CMA     4:0
`define DSC_EQ_STEP_MU_DD      12:8
`define DSC_EQ_STEP_LEAK       20:16
`define DSC_EQ_CMA_RADIUS_R    15:0
`define DSC_EQ_DD_LEVEL_A      8:0
`define DSC_EQ_SING_THRESHOLD  15:0
`define DSC_EQ_SING_PERIOD     23:16
`define DSC_FOE_CTRL_TRACK     0
`define DSC_FOE_CTRL_PRELOAD   1
`define DSC_FOE_CTRL_AVG       11:8
`define DSC_FOE_CTRL_SMOOTH    15:12
`define DSC_FOE_NCO_FREQ       19:0
`define DSC_CPR_CTRL_TRACK_SHIFT 3:0
`define DSC_CPR_CTRL_GAIN_SHIFT  7:4
`define DSC_CPR_CTRL_VV_WINDOW  9:8
`define DSC_DEMAP_CTRL_FORMAT  0
`define DSC_DEMAP_CTRL_DIFF    1
`define DSC_DEMAP_SCALE_X      11:0
`define DSC_DEMAP_SCALE_Y      27:16
`define DSC_DEMAP_LEVEL_D      8:0
`define DSC_TONE_CTRL_NARROW   5:0
`define DSC_TONE_CTRL_WIDE     13:8
`define DSC_TONE_CTRL_AVG      19:16
`define DSC_TIMING_CTRL_ENABLE 0
`define DSC_TIMING_CTRL_KP     11:8
`define DSC_TIMING_CTRL_KI     15:12
`define DSC_TIMING_CTRL_KF     19:16
`define DSC_TIMING_LOCK_THRESHOLD 15:0
`define DSC_TIMING_LOCK_COUNT  23:16
`define DSC_CDEST_CTRL_FLUSH   5:0
`define DSC_CDEST_CTRL_COARSE_ACC 10:8
`define DSC_CDEST_CTRL_FINE_ACC 14:12
`define DSC_CDEST_CTRL_COARSE_SHIFT 20:16
`define DSC_CDEST_CTRL_FINE_SHIFT 28:24
`define DSC_CDEST_STEP         15:0
`define DSC_CDEST_HALF         23:16
`define DSC_CDEST_CENTER_CENTER 17:0

`define DSC_MON_CTRL_WINDOW     4:0
`define DSC_SEQ_CTRL_ENABLE     0
`define DSC_SEQ_CTRL_CD_PROV    1
`define DSC_SEQ_CTRL_FALLBACK   2
`define DSC_SEQ_CTRL_SCALE_AUTO 3
`define DSC_SEQ_CD_CD           17:0
`define DSC_SEQ_LOCK_EVM        15:0
`define DSC_SEQ_LOCK_WINDOWS    23:16
`define DSC_SEQ_LOCK_SLIPS      31:24
`define DSC_SEQ_LOL_EVM         15:0
`define DSC_SEQ_LOL_WINDOWS     23:16

// sequencer-owned words: index into the owned bus, register and owned bits
`define DSC_NUM_OWN            6
`define DSC_OWN_CD_VALUE       0
`define DSC_OWN_CD_DELTA       1
`define DSC_OWN_EQ_CTRL        2
`define DSC_OWN_FOE_CTRL       3
`define DSC_OWN_FOE_NCO        4
`define DSC_OWN_DEMAP_SCALE    5
`define DSC_OWN_CD_VALUE_BITS    32'h0003_FFFF
`define DSC_OWN_CD_DELTA_BITS    32'h0000_0FFF
`define DSC_OWN_EQ_CTRL_BITS     32'h0000_0007
`define DSC_OWN_FOE_CTRL_BITS    32'h0000_0002
`define DSC_OWN_FOE_NCO_BITS     32'h000F_FFFF
`define DSC_OWN_DEMAP_SCALE_BITS 32'h0FFF_0FFF

// status fields
`define DSC_EQ_STATUS_MODE     1:0
`define DSC_EQ_STATUS_CMA_FORCED 2
`define DSC_EQ_STATUS_TAP_BUSY 3
`define DSC_TONE_DELTA_VALUE   11:0
`define DSC_TONE_DELTA_VALID   31
`define DSC_TIMING_STATUS_LOCK 0
`define DSC_TIMING_STATUS_HOLD 1
`define DSC_TIMING_STATUS_ERROR 31:16
`define DSC_CDEST_STATUS_BUSY  0
`define DSC_CDEST_STATUS_DONE  1
`define DSC_CDEST_STATUS_ABORTED 2
`define DSC_CDEST_STATUS_FINE  3
`define DSC_CDEST_STATUS_INDEX 15:8

`endif
