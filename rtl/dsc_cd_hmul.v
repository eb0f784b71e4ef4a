`include "dsc_defs.vh"

module dsc_cd_hmul #(
    parameter N = 2048,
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
    output [      TAG_W-1:0] m_tag,
    output [2*(N/8)*X_W-1:0] m_data
);

  localparam LANES = N / 8;
  localparam PROD_W = X_W + C_W + 1;
  localparam SUM_W = PROD_W;
  localparam FRAC = C_W - 2;

  // products
  reg                       prod_valid_reg;
  reg  [         TAG_W-1:0] prod_tag_reg;
  wire [3*LANES*PROD_W-1:0] products;

  always @(posedge clk) begin
    if (rst) prod_valid_reg <= 1'b0;
    else if (tick) prod_valid_reg <= s_valid;
  end

  always @(posedge clk) begin
    if (tick & s_valid) prod_tag_reg <= s_tag;
  end

  // sum, round half away from zero, saturate
  reg                   m_valid_reg;
  reg [      TAG_W-1:0] m_tag_reg;
  reg [2*LANES*X_W-1:0] m_data_reg;

  always @(posedge clk) begin
    if (rst) m_valid_reg <= 1'b0;
    else if (tick) m_valid_reg <= prod_valid_reg;
  end

  always @(posedge clk) begin
    if (tick & prod_valid_reg) m_tag_reg <= prod_tag_reg;
  end

  localparam SHIFT_W = SUM_W - FRAC;

  function [X_W-1:0] round_sat;
    input signed [SUM_W-1:0] value;
    // the fraction bits only decide the rounding
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [  SUM_W-1:0] biased;
    /* verilator lint_on UNUSEDSIGNAL */
    reg signed [SHIFT_W-1:0] shifted;
    begin
      biased = value + $signed({{(SUM_W - FRAC) {1'b0}}, 1'b1, {(FRAC - 1) {1'b0}}}) -
          $signed({{(SUM_W - 1) {1'b0}}, value[SUM_W-1]});
      shifted = biased[SUM_W-1:FRAC];
      if (shifted[SHIFT_W-1:X_W-1] != {(SHIFT_W - X_W + 1) {shifted[SHIFT_W-1]}})
        round_sat = {shifted[SHIFT_W-1], {(X_W - 1) {~shifted[SHIFT_W-1]}}};
      else round_sat = shifted[X_W-1:0];
    end
  endfunction

  genvar k;
  generate
    for (k = 0; k < LANES; k = k + 1) begin : g_lane
      wire signed [X_W-1:0] x_re = s_data[2*k*X_W+:X_W];
      wire signed [X_W-1:0] x_im = s_data[(2*k+1)*X_W+:X_W];
      wire signed [C_W-1:0] h_re = s_coef[2*k*C_W+:C_W];
      wire signed [C_W-1:0] h_im = s_coef[(2*k+1)*C_W+:C_W];
      wire signed [  X_W:0] x_sum = {x_re[X_W-1], x_re} + {x_im[X_W-1], x_im};
      wire signed [  C_W:0] h_sum = {h_re[C_W-1], h_re} + {h_im[C_W-1], h_im};
      wire signed [  C_W:0] h_diff = {h_im[C_W-1], h_im} - {h_re[C_W-1], h_re};

      dsc_cmul #(
          .A_W(X_W),
          .B_W(C_W)
      ) u_cmul (
          .clk      (clk),
          .tick     (tick & s_valid),
          .s_a      ({x_sum, x_im, x_re}),
          .s_b      ({h_sum, h_diff, h_re}),
          .m_product(products[3*k*PROD_W+:3*PROD_W])
      );

      wire signed [PROD_W-1:0] k1 = products[(3*k)*PROD_W+:PROD_W];
      wire signed [PROD_W-1:0] k2 = products[(3*k+1)*PROD_W+:PROD_W];
      wire signed [PROD_W-1:0] k3 = products[(3*k+2)*PROD_W+:PROD_W];
      wire signed [ SUM_W-1:0] sum_re = k1 - k3;
      wire signed [ SUM_W-1:0] sum_im = k1 + k2;

      always @(posedge clk) begin
        if (tick & prod_valid_reg) begin
          m_data_reg[2*k*X_W+:X_W]     <= round_sat(sum_re);
          m_data_reg[(2*k+1)*X_W+:X_W] <= round_sat(sum_im);
        end
      end
    end
  endgenerate

  assign m_valid = m_valid_reg;
  assign m_tag   = m_tag_reg;
  assign m_data  = m_data_reg;

endmodule
