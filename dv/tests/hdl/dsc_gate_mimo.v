`include "dsc_defs.vh"

// data outputs left open, so that a flat synthesis keeps only the control cone
module dsc_gate_mimo #(
    parameter P = 16
) (
    input                                   clk,
    input                                   rst,
    input                                   tick,
    input                                   s_cd_valid,
    input                                   s_cd_first,
    input  [              `DSC_EPOCH_W-1:0] s_cd_epoch,
    input  [             2*P*`DSC_CD_W-1:0] s_cd_x,
    input  [             2*P*`DSC_CD_W-1:0] s_cd_y,
    input  [2*`DSC_NUM_TAPS*`DSC_TAP_W-1:0] s_tap,
    output                                  m_eq_valid,
    output                                  m_eq_first,
    output [              `DSC_EPOCH_W-1:0] m_eq_epoch
);

  dsc_mimo #(
      .P(P)
  ) u_mimo (
      .clk       (clk),
      .rst       (rst),
      .tick      (tick),
      .s_cd_valid(s_cd_valid),
      .s_cd_first(s_cd_first),
      .s_cd_epoch(s_cd_epoch),
      .s_cd_x    (s_cd_x),
      .s_cd_y    (s_cd_y),
      .s_tap     (s_tap),
      .m_eq_valid(m_eq_valid),
      .m_eq_first(m_eq_first),
      .m_eq_epoch(m_eq_epoch),
      .m_eq_x    (),
      .m_eq_y    ()
  );

endmodule
