`include "dsc_defs.vh"

module dsc_cpr_bps_rot (
    input                         clk,
    input                         tick,
    input  signed [`DSC_EQ_W-1:0] s_re,
    input  signed [`DSC_EQ_W-1:0] s_im,
    input  signed [         11:0] s_cos,
    input  signed [         11:0] s_sin,
    output signed [         10:0] m_re,
    output signed [         10:0] m_im
);

  localparam PROD_W = `DSC_EQ_W + 12;
  localparam SUM_W = PROD_W + 1;
  localparam signed [SUM_W-1:0] HALF = 512;

  reg signed [PROD_W-1:0] re_cos_reg;
  reg signed [PROD_W-1:0] im_sin_reg;
  reg signed [PROD_W-1:0] im_cos_reg;
  reg signed [PROD_W-1:0] re_sin_reg;
  reg signed [10:0] out_re_reg;
  reg signed [10:0] out_im_reg;

  // the rounded sums stay within 11 bits after the shift
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SUM_W-1:0] sum_re = re_cos_reg + im_sin_reg + HALF;
  wire signed [SUM_W-1:0] sum_im = im_cos_reg - re_sin_reg + HALF;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (tick) begin
      re_cos_reg <= s_re * s_cos;
      im_sin_reg <= s_im * s_sin;
      im_cos_reg <= s_im * s_cos;
      re_sin_reg <= s_re * s_sin;
      out_re_reg <= sum_re[20:10];
      out_im_reg <= sum_im[20:10];
    end
  end

  assign m_re = out_re_reg;
  assign m_im = out_im_reg;

endmodule
