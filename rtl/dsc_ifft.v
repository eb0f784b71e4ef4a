`include "dsc_defs.vh"

module dsc_ifft #(
    parameter N     = 2048,
    parameter IN_W  = 14,
    parameter OUT_W = 10,
    parameter TAG_W = 4
) (
    input                      clk,
    input                      rst,
    input                      tick,
    input                      s_valid,
    input  [        TAG_W-1:0] s_tag,
    input  [ 2*(N/8)*IN_W-1:0] s_data,
    output                     m_valid,
    output [              2:0] m_row,
    output [        TAG_W-1:0] m_tag,
    output [2*(N/8)*OUT_W-1:0] m_data
);

  dsc_fft #(
      .N      (N),
      .IN_W   (IN_W),
      .OUT_W  (OUT_W),
      .TAG_W  (TAG_W),
      .INVERSE(1)
  ) u_fft (
      .clk    (clk),
      .rst    (rst),
      .tick   (tick),
      .s_valid(s_valid),
      .s_tag  (s_tag),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_row  (m_row),
      .m_tag  (m_tag),
      .m_data (m_data)
  );

endmodule
