`include "dsc_defs.vh"

module dsc_foe_power (
    input                         clk,
    input                         tick,
    input  signed [`DSC_EQ_W-1:0] s_re,
    input  signed [`DSC_EQ_W-1:0] s_im,
    input  signed [`DSC_EQ_W-1:0] s_prev_re,
    input  signed [`DSC_EQ_W-1:0] s_prev_im,
    output signed [         23:0] m_re,
    output signed [         23:0] m_im
);

  localparam EW = `DSC_EQ_W;
  localparam PROD_W = 2 * EW;
  localparam F_W = 24;

  function signed [11:0] clamp_d;
    input signed [PROD_W-7:0] value;
    begin
      if (value > 2047) clamp_d = 12'sd2047;
      else if (value < -2047) clamp_d = -12'sd2047;
      else clamp_d = value[11:0];
    end
  endfunction

  function signed [11:0] clamp_q;
    input signed [15:0] value;
    begin
      if (value > 16'sd2047) clamp_q = 12'sd2047;
      else if (value < -16'sd2047) clamp_q = -12'sd2047;
      else clamp_q = value[11:0];
    end
  endfunction

  reg signed [PROD_W-1:0] p_rr_reg;
  reg signed [PROD_W-1:0] p_ii_reg;
  reg signed [PROD_W-1:0] p_ir_reg;
  reg signed [PROD_W-1:0] p_ri_reg;
  reg signed [11:0] d_re_reg;
  reg signed [11:0] d_im_reg;
  reg signed [23:0] d_rr_reg;
  reg signed [23:0] d_ii_reg;
  reg signed [23:0] d_ri_reg;
  reg signed [11:0] q_re_reg;
  reg signed [11:0] q_im_reg;
  reg signed [23:0] q_rr_reg;
  reg signed [23:0] q_ii_reg;
  reg signed [23:0] q_ri_reg;
  reg signed [F_W-1:0] f_re_reg;
  reg signed [F_W-1:0] f_im_reg;

  // the rounding drops the low bits of the sums
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PROD_W:0] d_re_sum = p_rr_reg + p_ii_reg + 64;
  wire signed [PROD_W:0] d_im_sum = p_ir_reg - p_ri_reg + 64;
  wire signed [24:0] q_re_sum = d_rr_reg - d_ii_reg + 256;
  wire signed [24:0] q_im_sum = 2 * d_ri_reg + 256;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (tick) begin
      // difference products
      p_rr_reg <= s_re * s_prev_re;
      p_ii_reg <= s_im * s_prev_im;
      p_ir_reg <= s_im * s_prev_re;
      p_ri_reg <= s_re * s_prev_im;

      // difference, rounded to 12 bits
      d_re_reg <= clamp_d(d_re_sum[PROD_W:7]);
      d_im_reg <= clamp_d(d_im_sum[PROD_W:7]);

      // square
      d_rr_reg <= d_re_reg * d_re_reg;
      d_ii_reg <= d_im_reg * d_im_reg;
      d_ri_reg <= d_re_reg * d_im_reg;
      q_re_reg <= clamp_q(q_re_sum[24:9]);
      q_im_reg <= clamp_q(q_im_sum[24:9]);

      // fourth power
      q_rr_reg <= q_re_reg * q_re_reg;
      q_ii_reg <= q_im_reg * q_im_reg;
      q_ri_reg <= q_re_reg * q_im_reg;
      f_re_reg <= q_rr_reg - q_ii_reg;
      f_im_reg <= 2 * q_ri_reg;
    end
  end

  assign m_re = f_re_reg;
  assign m_im = f_im_reg;

endmodule
