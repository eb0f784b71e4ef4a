`include "dsc_defs.vh"

module dsc_cd_hmul #(
    parameter N = 2048,
    parameter X_W = 14,
    parameter C_W = 10,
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
    output [      TAG_W-1:0] m_tag,
    output [2*(N/8)*X_W-1:0] m_data
);

  localparam LANES = N / 8;
  localparam FRAC = C_W - 2;

  // products, then sum, round half away from zero and saturate
  reg                   prod_valid_reg;
  reg [      TAG_W-1:0] prod_tag_reg;
  reg                   m_valid_reg;
  reg [      TAG_W-1:0] m_tag_reg;
  reg [2*LANES*X_W-1:0] m_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      prod_valid_reg <= 1'b0;
      m_valid_reg    <= 1'b0;
    end else if (tick) begin
      prod_valid_reg <= s_valid;
      m_valid_reg    <= prod_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      prod_tag_reg <= {TAG_W{1'b0}};
      m_tag_reg    <= {TAG_W{1'b0}};
    end else begin
      if (tick & s_valid) prod_tag_reg <= s_tag;
      if (tick & prod_valid_reg) m_tag_reg <= prod_tag_reg;
    end
  end

  genvar k;
  generate
    for (k = 0; k < LANES; k = k + 1) begin : g_lane
      wire signed [  X_W-1:0] x_re = s_data[2*k*X_W+:X_W];
      wire signed [  X_W-1:0] x_im = s_data[(2*k+1)*X_W+:X_W];
      wire signed [  C_W-1:0] h_re = s_coef[2*k*C_W+:C_W];
      wire signed [  C_W-1:0] h_im = s_coef[(2*k+1)*C_W+:C_W];
      wire signed [    X_W:0] x_sum = {x_re[X_W-1], x_re} + {x_im[X_W-1], x_im};
      wire signed [    C_W:0] h_sum = {h_re[C_W-1], h_re} + {h_im[C_W-1], h_im};
      wire signed [    C_W:0] h_diff = {h_im[C_W-1], h_im} - {h_re[C_W-1], h_re};
      wire        [2*X_W-1:0] product;

      dsc_cmul #(
          .A_W  (X_W),
          .B_W  (C_W),
          .OUT_W(X_W),
          .SHIFT(FRAC),
          .ROUND(`DSC_ROUND_HALF_AWAY),
          .LIMIT(`DSC_LIMIT_FULL)
      ) u_cmul (
          .clk      (clk),
          .tick     (tick & s_valid),
          .s_a      ({x_sum, x_im, x_re}),
          .s_b      ({h_sum, h_diff, h_re}),
          .m_product(product)
      );

      always @(posedge clk) begin
        if (tick & prod_valid_reg) m_data_reg[2*k*X_W+:2*X_W] <= product;
      end
    end
  endgenerate

  assign m_valid = m_valid_reg;
  assign m_tag   = m_tag_reg;
  assign m_data  = m_data_reg;

endmodule
