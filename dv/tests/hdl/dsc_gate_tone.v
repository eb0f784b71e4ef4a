`include "dsc_defs.vh"
`include "dsc_acq.vh"

// data outputs left open, so that a flat synthesis keeps only the control cone
module dsc_gate_tone #(
    parameter P = 16,
    parameter N = 256
) (
    input                              clk,
    input                              rst,
    input                              tick,
    input                              s_spec_valid,
    input  [                      2:0] s_spec_row,
    input  [         `DSC_EPOCH_W-1:0] s_spec_epoch,
    input  [2*(N/8)*(`DSC_FE_W+4)-1:0] s_spec_x,
    input  [2*(N/8)*(`DSC_FE_W+4)-1:0] s_spec_y,
    input                              s_fwd_valid,
    input  [                      2:0] s_fwd_row,
    input  [         `DSC_EPOCH_W-1:0] s_fwd_epoch,
    input  [2*(N/8)*(`DSC_FE_W+4)-1:0] s_fwd_x,
    input  [2*(N/8)*(`DSC_FE_W+4)-1:0] s_fwd_y,
    input  [                     31:0] cfg_tone_ctrl,
    input  [                     31:0] cfg_cd_delta,
    output                             m_tone_valid,
    output [         `DSC_BLOCK_W-1:0] m_tone_block,
    output [         `DSC_EPOCH_W-1:0] m_tone_epoch,
    output                             m_delta_valid,
    output [                     11:0] m_delta,
    output [                 32*2-1:0] stat_tone
);

  dsc_tone #(
      .P(P),
      .N(N)
  ) u_tone (
      .clk          (clk),
      .rst          (rst),
      .tick         (tick),
      .s_spec_valid (s_spec_valid),
      .s_spec_row   (s_spec_row),
      .s_spec_epoch (s_spec_epoch),
      .s_spec_x     (s_spec_x),
      .s_spec_y     (s_spec_y),
      .s_fwd_valid  (s_fwd_valid),
      .s_fwd_row    (s_fwd_row),
      .s_fwd_epoch  (s_fwd_epoch),
      .s_fwd_x      (s_fwd_x),
      .s_fwd_y      (s_fwd_y),
      .cfg_tone_ctrl(cfg_tone_ctrl),
      .cfg_cd_delta (cfg_cd_delta),
      .m_tone_valid (m_tone_valid),
      .m_tone_block (m_tone_block),
      .m_tone_epoch (m_tone_epoch),
      .m_tone_narrow(),
      .m_tone_wide  (),
      .m_delta_valid(m_delta_valid),
      .m_delta      (m_delta),
      .m_delta_freq (),
      .stat_tone    (stat_tone)
  );

endmodule
