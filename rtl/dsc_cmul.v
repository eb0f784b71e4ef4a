`include "dsc_defs.vh"

module dsc_cmul #(
    parameter             A_W       = 10,
    parameter             B_W       = 12,
    parameter             OUT_W     = 0,
    parameter             SHIFT     = 1,
    parameter             ROUND     = `DSC_ROUND_HALF_UP,
    parameter             LIMIT     = `DSC_LIMIT_WRAP,
    parameter             FORM      = `DSC_CMUL_THREE,
    parameter             CONJUGATE = 0,
    parameter             B_CONST   = 0,
    parameter [2*B_W-1:0] B_VALUE   = {2 * B_W{1'b0}}
) (
    input clk,
    input tick,
    input [(FORM == `DSC_CMUL_FOUR ? 2 * A_W : 3 * A_W + 1)-1:0] s_a,
    // s_b goes unread when B_CONST is set
    /* verilator lint_off UNUSEDSIGNAL */
    input [(FORM == `DSC_CMUL_FOUR ? 2 * B_W : 3 * B_W + 2)-1:0] s_b,
    /* verilator lint_on UNUSEDSIGNAL */
    output [(OUT_W != 0 ? 2 * OUT_W : (FORM == `DSC_CMUL_FOUR ? 4 * (A_W + B_W) : 3 * (A_W + B_W + 1)))-1:0] m_product
);

  localparam FOUR = (FORM == `DSC_CMUL_FOUR);
  localparam PROD_W = FOUR ? A_W + B_W : A_W + B_W + 1;
  localparam SUM_W = PROD_W + 2;
  localparam HIGH_W = SUM_W - SHIFT;

  wire signed [  A_W-1:0] a_re = s_a[0+:A_W];
  wire signed [  A_W-1:0] a_im = s_a[A_W+:A_W];

  // the sums go unread when OUT_W = 0
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SUM_W-1:0] sum_re;
  wire signed [SUM_W-1:0] sum_im;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    if (FOUR) begin : g_four
      // Four products; CONJUGATE multiplies by the conjugate of b. A constant
      // b is passed as B_VALUE, because the kept hierarchy of synthesis does
      // not fold a constant port into the products.
      wire signed [B_W-1:0] b_re = B_CONST ? B_VALUE[0+:B_W] : s_b[0+:B_W];
      wire signed [B_W-1:0] b_im = B_CONST ? B_VALUE[B_W+:B_W] : s_b[B_W+:B_W];

      reg signed [PROD_W-1:0] re_re_reg;
      reg signed [PROD_W-1:0] im_im_reg;
      reg signed [PROD_W-1:0] re_im_reg;
      reg signed [PROD_W-1:0] im_re_reg;

      always @(posedge clk) begin
        if (tick) begin
          re_re_reg <= a_re * b_re;
          im_im_reg <= a_im * b_im;
          re_im_reg <= a_re * b_im;
          im_re_reg <= a_im * b_re;
        end
      end

      wire signed [SUM_W-1:0] re_re_ext = {{2{re_re_reg[PROD_W-1]}}, re_re_reg};
      wire signed [SUM_W-1:0] im_im_ext = {{2{im_im_reg[PROD_W-1]}}, im_im_reg};
      wire signed [SUM_W-1:0] re_im_ext = {{2{re_im_reg[PROD_W-1]}}, re_im_reg};
      wire signed [SUM_W-1:0] im_re_ext = {{2{im_re_reg[PROD_W-1]}}, im_re_reg};

      if (CONJUGATE != 0) begin : g_conjugate
        assign sum_re = re_re_ext + im_im_ext;
        assign sum_im = im_re_ext - re_im_ext;
      end else begin : g_plain
        assign sum_re = re_re_ext - im_im_ext;
        assign sum_im = im_re_ext + re_im_ext;
      end

      if (OUT_W == 0) begin : g_products
        assign m_product = {im_re_reg, re_im_reg, im_im_reg, re_re_reg};
      end
    end else begin : g_three
      // The caller forms the pre-added operands once and shares them between
      // products: a is {re + im, im, re}, b is {re + im, im - re, re}.
      wire signed [B_W-1:0] b_re = s_b[0+:B_W];
      wire signed [A_W:0] a_sum = s_a[2*A_W+:A_W+1];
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

      wire signed [SUM_W-1:0] k1_ext = {{2{k1_reg[PROD_W-1]}}, k1_reg};
      wire signed [SUM_W-1:0] k2_ext = {{2{k2_reg[PROD_W-1]}}, k2_reg};
      wire signed [SUM_W-1:0] k3_ext = {{2{k3_reg[PROD_W-1]}}, k3_reg};

      assign sum_re = k1_ext - k3_ext;
      assign sum_im = k1_ext + k2_ext;

      if (OUT_W == 0) begin : g_products
        assign m_product = {k3_reg, k2_reg, k1_reg};
      end
    end
  endgenerate

  // OUT_W = 0 hands the products to a caller that sums several of them
  generate
    if (OUT_W != 0) begin : g_rounded
      localparam signed [HIGH_W-1:0] OUT_MAX = (1 <<< (OUT_W - 1)) - 1;
      localparam signed [HIGH_W-1:0] OUT_MIN = (LIMIT == `DSC_LIMIT_SYMMETRIC) ? -OUT_MAX : -OUT_MAX - 1;
      localparam signed [SUM_W-1:0] HALF = 1 <<< (SHIFT - 1);

      function [OUT_W-1:0] round_limit;
        input signed [SUM_W-1:0] value;
        // the fraction bits only decide the rounding
        /* verilator lint_off UNUSEDSIGNAL */
        reg signed [ SUM_W-1:0] biased;
        /* verilator lint_on UNUSEDSIGNAL */
        reg signed [HIGH_W-1:0] high;
        begin
          // half away from zero takes one off a negative value before the floor
          if (ROUND == `DSC_ROUND_HALF_AWAY)
            biased = value + HALF - {{(SUM_W - 1) {1'b0}}, value[SUM_W-1]};
          else biased = value + HALF;
          high = biased[SUM_W-1:SHIFT];
          if (LIMIT != `DSC_LIMIT_WRAP && high > OUT_MAX) round_limit = OUT_MAX[OUT_W-1:0];
          else if (LIMIT != `DSC_LIMIT_WRAP && high < OUT_MIN) round_limit = OUT_MIN[OUT_W-1:0];
          else round_limit = high[OUT_W-1:0];
        end
      endfunction

      assign m_product = {round_limit(sum_im), round_limit(sum_re)};
    end
  endgenerate

endmodule
