module dsc_cmul #(
    parameter A_W = 10,
    parameter B_W = 12
) (
    input                      clk,
    input                      tick,
    input  [          3*A_W:0] s_a,
    input  [        3*B_W+1:0] s_b,
    output [3*(A_W+B_W+1)-1:0] m_product
);

  localparam PROD_W = A_W + B_W + 1;

  // The caller forms the pre-added operands once and shares them between
  // products: a is {re + im, im, re}, b is {re + im, im - re, re}.
  wire signed [A_W-1:0] a_re = s_a[0+:A_W];
  wire signed [A_W-1:0] a_im = s_a[A_W+:A_W];
  wire signed [A_W:0] a_sum = s_a[2*A_W+:A_W+1];
  wire signed [B_W-1:0] b_re = s_b[0+:B_W];
  wire signed [B_W:0] b_diff = s_b[B_W+:B_W+1];
  wire signed [B_W:0] b_sum = s_b[2*B_W+1+:B_W+1];

  // three products: real part k1 - k3, imaginary part k1 + k2
  reg signed [PROD_W-1:0] k1_reg;
  reg signed [PROD_W-1:0] k2_reg;
  reg signed [PROD_W-1:0] k3_reg;

  always @(posedge clk) begin
    if (tick) begin
      k1_reg <= a_sum * b_re;
      k2_reg <= a_re * b_diff;
      k3_reg <= a_im * b_sum;
    end
  end

  assign m_product = {k3_reg, k2_reg, k1_reg};

endmodule
