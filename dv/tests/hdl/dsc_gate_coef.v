`include "dsc_defs.vh"

// data outputs left open, so that a flat synthesis keeps only the control cone
module dsc_gate_coef #(
    parameter P = 16,
    parameter N = 256
) (
    input                     clk,
    input                     rst,
    input                     tick,
    input  [            31:0] cfg_cd_value,
    input  [            31:0] cfg_cd_scale,
    input  [            31:0] cfg_cd_delta,
    input                     s_load,
    input  [`DSC_EPOCH_W-1:0] s_load_epoch,
    input                     s_start,
    input                     s_req_valid,
    input  [             2:0] s_req_row,
    input  [`DSC_EPOCH_W-1:0] s_req_epoch,
    output                    m_valid,
    output [             2:0] m_row,
    output [`DSC_EPOCH_W-1:0] m_epoch
);

  dsc_cd_coef #(
      .P(P),
      .N(N)
  ) u_coef (
      .clk         (clk),
      .rst         (rst),
      .tick        (tick),
      .cfg_cd_value(cfg_cd_value),
      .cfg_cd_scale(cfg_cd_scale),
      .cfg_cd_delta(cfg_cd_delta),
      .s_load      (s_load),
      .s_load_epoch(s_load_epoch),
      .s_start     (s_start),
      .s_req_valid (s_req_valid),
      .s_req_row   (s_req_row),
      .s_req_epoch (s_req_epoch),
      .m_valid     (m_valid),
      .m_row       (m_row),
      .m_epoch     (m_epoch),
      .m_coef      ()
  );

endmodule
