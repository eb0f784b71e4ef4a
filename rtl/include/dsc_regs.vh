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

`define DSC_ID_VALUE          32'h4453_4301

// windows
`define DSC_CFG_BASE          12'h100
`define DSC_STAT_BASE         12'h200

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
`define DSC_CFG_CD_VALUE       32
`define DSC_CFG_CD_SCALE       33
`define DSC_CFG_CD_DELTA       34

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

// events
`define DSC_EVT_COMMIT_DONE    0
`define DSC_EVT_STAT_DONE      1
`define DSC_EVT_EQ_REINIT      2
`define DSC_EVT_CPR_SLIP       3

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
`define DSC_EVT_MASK           8'h0F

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

// shadow fields
`define DSC_FE_SKEW_XI         5:0
`define DSC_FE_SKEW_XQ         13:8
`define DSC_FE_SKEW_YI         21:16
`define DSC_FE_SKEW_YQ         29:24
`define DSC_FE_IQ_GAIN         15:0
`define DSC_FE_AGC_TARGET_X    15:0
`define DSC_FE_AGC_TARGET_Y    31:16
`define DSC_FE_GAIN_GAIN       15:0
`define DSC_FE_STAT_CTRL_WINDOW 4:0
`define DSC_CD_VALUE_VALUE     17:0
`define DSC_CD_DELTA_DELTA     11:0

`endif
