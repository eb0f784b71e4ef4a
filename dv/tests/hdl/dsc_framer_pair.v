`include "dsc_defs.vh"

module dsc_framer_pair #(
    parameter P = 16,
    parameter N = 256
) (
    input                          clk,
    input                          rst,
    input                          tick,
    input                          s_valid,
    input  [                  1:0] s_epoch,
    input  [    2*P*`DSC_FE_W-1:0] s_data,
    output                         row_valid,
    output [                  2:0] row_index,
    output [                  1:0] row_epoch,
    output [2*(N/8)*`DSC_FE_W-1:0] row_data,
    output                         m_valid,
    output                         m_first,
    output [                  1:0] m_epoch,
    output [    2*P*`DSC_FE_W-1:0] m_data
);

  dsc_cd_framer #(
      .P(P),
      .N(N),
      .W(`DSC_FE_W)
  ) u_framer (
      .clk    (clk),
      .rst    (rst),
      .tick   (tick),
      .s_valid(s_valid),
      .s_epoch(s_epoch),
      .s_data (s_data),
      .m_valid(row_valid),
      .m_row  (row_index),
      .m_epoch(row_epoch),
      .m_data (row_data)
  );

  dsc_cd_deframer #(
      .P(P),
      .N(N),
      .W(`DSC_FE_W)
  ) u_deframer (
      .clk    (clk),
      .rst    (rst),
      .tick   (tick),
      .s_valid(row_valid),
      .s_row  (row_index),
      .s_epoch(row_epoch),
      .s_data (row_data),
      .m_valid(m_valid),
      .m_first(m_first),
      .m_epoch(m_epoch),
      .m_data (m_data)
  );

endmodule
