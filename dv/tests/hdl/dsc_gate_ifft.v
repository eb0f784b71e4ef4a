// data outputs left open, so that a flat synthesis keeps only the control cone
module dsc_gate_ifft #(
    parameter N = 256,
    parameter IN_W = 14,
    parameter OUT_W = 10,
    parameter TAG_W = 4
) (
    input                     clk,
    input                     rst,
    input                     tick,
    input                     s_valid,
    input  [       TAG_W-1:0] s_tag,
    input  [2*(N/8)*IN_W-1:0] s_data,
    output                    m_valid,
    output [             2:0] m_row,
    output [       TAG_W-1:0] m_tag
);

  dsc_ifft #(
      .N    (N),
      .IN_W (IN_W),
      .OUT_W(OUT_W),
      .TAG_W(TAG_W)
  ) u_ifft (
      .clk    (clk),
      .rst    (rst),
      .tick   (tick),
      .s_valid(s_valid),
      .s_tag  (s_tag),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_row  (m_row),
      .m_tag  (m_tag),
      .m_data ()
  );

endmodule
