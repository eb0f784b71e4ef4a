// data outputs left open, so that a flat synthesis keeps only the control cone
module dsc_gate_hmul #(
    parameter N = 256,
    parameter X_W = 14,
    parameter C_W = 12,
    parameter TAG_W = 4
) (
    input                    clk,
    input                    rst,
    input                    tick,
    input                    s_valid,
    input  [      TAG_W-1:0] s_tag,
    input  [2*(N/8)*X_W-1:0] s_data,
    input  [2*(N/8)*C_W-1:0] s_coef,
    output                   m_valid,
    output [      TAG_W-1:0] m_tag
);

  dsc_cd_hmul #(
      .N    (N),
      .X_W  (X_W),
      .C_W  (C_W),
      .TAG_W(TAG_W)
  ) u_hmul (
      .clk    (clk),
      .rst    (rst),
      .tick   (tick),
      .s_valid(s_valid),
      .s_tag  (s_tag),
      .s_data (s_data),
      .s_coef (s_coef),
      .m_valid(m_valid),
      .m_tag  (m_tag),
      .m_data ()
  );

endmodule
