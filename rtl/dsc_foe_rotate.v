`include "dsc_defs.vh"

module dsc_foe_rotate (
    input                         clk,
    input                         tick,
    input  signed [`DSC_EQ_W-1:0] s_re,
    input  signed [`DSC_EQ_W-1:0] s_im,
    input  signed [          9:0] s_cos,
    input  signed [          9:0] s_sin,
    output signed [`DSC_EQ_W-1:0] m_re,
    output signed [`DSC_EQ_W-1:0] m_im
);

  localparam A_W = `DSC_EQ_W;
  localparam B_W = 11;

  // operands of (re + j im)(cos - j sin), pre-added; -sin - cos needs the
  // eleventh bit of B_W when both are -512
  reg  [    3*A_W:0] a_reg;
  reg  [  3*B_W+1:0] b_reg;
  wire [2*A_W-1:0] product;
  reg  [2*A_W-1:0] out_reg;

  wire signed [B_W-1:0] cosine = {s_cos[9], s_cos};
  wire signed [B_W-1:0] sine = {s_sin[9], s_sin};

  always @(posedge clk) begin
    if (tick) begin
      a_reg <= {{s_re[A_W-1], s_re} + {s_im[A_W-1], s_im}, s_im, s_re};
      b_reg <= {{cosine[B_W-1], cosine} - {sine[B_W-1], sine}, -{sine[B_W-1], sine} - {cosine[B_W-1], cosine}, cosine};
    end
  end

  dsc_cmul #(
      .A_W  (A_W),
      .B_W  (B_W),
      .OUT_W(A_W),
      .SHIFT(9),
      .ROUND(`DSC_ROUND_HALF_UP),
      .LIMIT(`DSC_LIMIT_SYMMETRIC)
  ) u_cmul (
      .clk      (clk),
      .tick     (tick),
      .s_a      (a_reg),
      .s_b      (b_reg),
      .m_product(product)
  );

  always @(posedge clk) begin
    if (tick) out_reg <= product;
  end

  assign m_re = out_reg[0+:A_W];
  assign m_im = out_reg[A_W+:A_W];

endmodule
