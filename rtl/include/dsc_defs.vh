`ifndef DSC_DEFS_VH
`define DSC_DEFS_VH

// bus widths per real component
`ifndef DSC_ADC_W
`define DSC_ADC_W 8
`endif
`ifndef DSC_FE_W
`define DSC_FE_W 10
`endif
`ifndef DSC_CD_W
`define DSC_CD_W 10
`endif
`ifndef DSC_EQ_W
`define DSC_EQ_W 10
`endif

// adaptation window samples, the upper bits of the cd bus
`ifndef DSC_WIN_W
`define DSC_WIN_W 6
`endif

// front-end skew taps, 1.0 = 2^(DSC_SKEW_COEF_W - 2)
`define DSC_SKEW_TAPS 5
`define DSC_SKEW_COEF_W 9

// equalizer taps on the tap bus, 1.0 = 2^10
`ifndef DSC_TAP_W
`define DSC_TAP_W 12
`endif

// taps as the mimo multiplies them, the upper bits of the tap bus, 1.0 = 2^8
`ifndef DSC_MIMO_TAP_W
`define DSC_MIMO_TAP_W 10
`endif
`define DSC_NUM_TAPS 60

// phase in turns, unsigned
`ifndef DSC_PH_W
`define DSC_PH_W 8
`endif

// phase-search window, groups on each side of the centre group
`ifndef DSC_BPS_HALF
`define DSC_BPS_HALF 6
`endif

// llr port
`define DSC_LLR_W 5
`define DSC_LLR_PER_SYM 4
`define DSC_MODE_W 2
`define DSC_MODE_QPSK 2'd0
`define DSC_MODE_16QAM 2'd1

// sideband
`define DSC_EPOCH_W 2

// rounding and limiting of dsc_cmul
`define DSC_ROUND_HALF_UP 0
`define DSC_ROUND_HALF_AWAY 1
`define DSC_LIMIT_WRAP 0
`define DSC_LIMIT_FULL 1
`define DSC_LIMIT_SYMMETRIC 2
`define DSC_CMUL_THREE 0
`define DSC_CMUL_FOUR 1

// register file
`define DSC_APB_AW 12
`define DSC_NUM_CFG 64
`define DSC_NUM_STAT 64
`define DSC_NUM_EVT 8

`endif
