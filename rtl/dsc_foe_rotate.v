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

  localparam PROD_W = `DSC_EQ_W + 10;
  localparam SUM_W = PROD_W + 1;
  localparam signed [SUM_W-1:0] HALF = 256;
  localparam signed [SUM_W-10:0] OUT_MAX = 511;
  localparam signed [SUM_W-10:0] OUT_MIN = -511;

  reg signed [PROD_W-1:0] re_cos_reg;
  reg signed [PROD_W-1:0] im_sin_reg;
  reg signed [PROD_W-1:0] im_cos_reg;
  reg signed [PROD_W-1:0] re_sin_reg;
  // the low nine bits are rounded away
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [SUM_W-1:0] sum_re_reg;
  reg signed [SUM_W-1:0] sum_im_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [`DSC_EQ_W-1:0] out_re_reg;
  reg signed [`DSC_EQ_W-1:0] out_im_reg;

  wire signed [SUM_W-10:0] shift_re = sum_re_reg[SUM_W-1:9];
  wire signed [SUM_W-10:0] shift_im = sum_im_reg[SUM_W-1:9];

  function signed [`DSC_EQ_W-1:0] clamp;
    input signed [SUM_W-10:0] value;
    begin
      if (value > OUT_MAX) clamp = OUT_MAX[`DSC_EQ_W-1:0];
      else if (value < OUT_MIN) clamp = OUT_MIN[`DSC_EQ_W-1:0];
      else clamp = value[`DSC_EQ_W-1:0];
    end
  endfunction

  always @(posedge clk) begin
    if (tick) begin
      // products
      re_cos_reg <= s_re * s_cos;
      im_sin_reg <= s_im * s_sin;
      im_cos_reg <= s_im * s_cos;
      re_sin_reg <= s_re * s_sin;

      // sums with rounding
      sum_re_reg <= re_cos_reg + im_sin_reg + HALF;
      sum_im_reg <= im_cos_reg - re_sin_reg + HALF;

      // shift and clamp
      out_re_reg <= clamp(shift_re);
      out_im_reg <= clamp(shift_im);
    end
  end

  assign m_re = out_re_reg;
  assign m_im = out_im_reg;

endmodule
