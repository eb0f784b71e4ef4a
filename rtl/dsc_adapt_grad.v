`include "dsc_defs.vh"

module dsc_adapt_grad #(
    parameter G = 4,
    parameter SUM_W = 27
) (
    input                      clk,
    input                      tick,
    input  [         G*24-1:0] s_err,
    input  [G*2*`DSC_CD_W-1:0] s_sample,
    input  [        SUM_W-1:0] s_round,
    output [      2*SUM_W-1:0] m_grad
);

  localparam EW = 12;
  localparam SW = `DSC_CD_W;
  localparam PROD_W = EW + SW;
  localparam TERMS = 2 * G;
  localparam GROUPS = (TERMS + 3) / 4;
  localparam GROUP_W = PROD_W + 2;


  // error times conjugate sample
  reg signed [EW-1:0] err_re[0:G-1];
  reg signed [EW-1:0] err_im[0:G-1];
  reg signed [SW-1:0] smp_re[0:G-1];
  reg signed [SW-1:0] smp_im[0:G-1];

  always @* begin : operand_loop
    integer g;
    for (g = 0; g < G; g = g + 1) begin
      err_re[g] = s_err[g*24+:EW];
      err_im[g] = s_err[g*24+EW+:EW];
      smp_re[g] = s_sample[2*g*SW+:SW];
      smp_im[g] = s_sample[(2*g+1)*SW+:SW];
    end
  end

  reg signed [PROD_W-1:0] term_re_reg[0:TERMS-1];
  reg signed [PROD_W-1:0] term_im_reg[0:TERMS-1];

  always @(posedge clk) begin : product_loop
    integer g;
    if (tick) begin
      for (g = 0; g < G; g = g + 1) begin
        term_re_reg[2*g]   <= err_re[g] * smp_re[g];
        term_re_reg[2*g+1] <= err_im[g] * smp_im[g];
        term_im_reg[2*g]   <= err_im[g] * smp_re[g];
        term_im_reg[2*g+1] <= -(err_re[g] * smp_im[g]);
      end
    end
  end

  // four-operand sums
  reg signed [GROUP_W-1:0] group_re_next[0:GROUPS-1];
  reg signed [GROUP_W-1:0] group_im_next[0:GROUPS-1];
  reg signed [GROUP_W-1:0] group_re_reg [0:GROUPS-1];
  reg signed [GROUP_W-1:0] group_im_reg [0:GROUPS-1];

  always @* begin : group_sum_loop
    integer g;
    integer t;
    for (g = 0; g < GROUPS; g = g + 1) begin
      group_re_next[g] = 0;
      group_im_next[g] = 0;
      for (t = 4 * g; t < 4 * g + 4; t = t + 1) begin
        if (t < TERMS) begin
          group_re_next[g] = group_re_next[g] + {{2{term_re_reg[t][PROD_W-1]}}, term_re_reg[t]};
          group_im_next[g] = group_im_next[g] + {{2{term_im_reg[t][PROD_W-1]}}, term_im_reg[t]};
        end
      end
    end
  end

  always @(posedge clk) begin : group_loop
    integer g;
    if (tick) begin
      for (g = 0; g < GROUPS; g = g + 1) begin
        group_re_reg[g] <= group_re_next[g];
        group_im_reg[g] <= group_im_next[g];
      end
    end
  end

  // total plus rounding constant
  reg signed [SUM_W-1:0] sum_re_next;
  reg signed [SUM_W-1:0] sum_im_next;
  reg signed [SUM_W-1:0] sum_re_reg;
  reg signed [SUM_W-1:0] sum_im_reg;

  always @* begin : total_loop
    integer g;
    sum_re_next = s_round;
    sum_im_next = s_round;
    for (g = 0; g < GROUPS; g = g + 1) begin
      sum_re_next = sum_re_next + {{(SUM_W - GROUP_W) {group_re_reg[g][GROUP_W-1]}}, group_re_reg[g]};
      sum_im_next = sum_im_next + {{(SUM_W - GROUP_W) {group_im_reg[g][GROUP_W-1]}}, group_im_reg[g]};
    end
  end

  always @(posedge clk) begin
    if (tick) begin
      sum_re_reg <= sum_re_next;
      sum_im_reg <= sum_im_next;
    end
  end

  assign m_grad = {sum_im_reg, sum_re_reg};

endmodule
