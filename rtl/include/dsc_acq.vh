`ifndef DSC_ACQ_VH
`define DSC_ACQ_VH

// clock synthesizer: steps per symbol period, and words from the word a step
// belongs to until the first word sampled with it
`define DSC_CLK_STEP_DIV 128
`define DSC_CLK_STEP_LATENCY 8

// tone matrix: four complex entries of 32-bit parts
`define DSC_TONE_W 32
`define DSC_TONE_MAT_W (8 * `DSC_TONE_W)

// block index on the tone bus
`define DSC_BLOCK_W 32

// cd value in ps/nm
`define DSC_CDV_W 18

`endif
