`include "dsc_defs.vh"

module dsc_cpr_bps_rot #(
    parameter TRIAL_W = 10
) (
    input                         clk,
    input                         tick,
    input  signed [`DSC_EQ_W-1:0] s_re,
    input  signed [`DSC_EQ_W-1:0] s_im,
    input         [3*TRIAL_W+1:0] s_entry,
    output signed [         10:0] m_re,
    output signed [         10:0] m_im
);

  localparam EW = `DSC_EQ_W;
  localparam PROD_W = EW + TRIAL_W + 1;
  localparam SHIFT = TRIAL_W - 2;
  localparam signed [PROD_W:0] HALF = 1 << (SHIFT - 1);

  // s_entry holds the conjugate of the table entry, pre-added as dsc_cmul takes it
  wire signed [EW:0] pair = {s_re[EW-1], s_re} + {s_im[EW-1], s_im};
  wire [3*PROD_W-1:0] product;

  dsc_cmul #(
      .A_W(EW),
      .B_W(TRIAL_W)
  ) u_cmul (
      .clk      (clk),
      .tick     (tick),
      .s_a      ({pair, s_im, s_re}),
      .s_b      (s_entry),
      .m_product(product)
  );

  wire signed [PROD_W-1:0] k1 = product[0+:PROD_W];
  wire signed [PROD_W-1:0] k2 = product[PROD_W+:PROD_W];
  wire signed [PROD_W-1:0] k3 = product[2*PROD_W+:PROD_W];

  // the rounded sums stay within 11 bits after the shift
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PROD_W:0] sum_re = k1 - k3 + HALF;
  wire signed [PROD_W:0] sum_im = k1 + k2 + HALF;
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed [10:0] out_re_reg;
  reg signed [10:0] out_im_reg;

  always @(posedge clk) begin
    if (tick) begin
      out_re_reg <= sum_re[SHIFT+:11];
      out_im_reg <= sum_im[SHIFT+:11];
    end
  end

  assign m_re = out_re_reg;
  assign m_im = out_im_reg;

endmodule
