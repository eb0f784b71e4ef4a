`include "dsc_defs.vh"

module dsc_adapt_grad #(
    parameter G = 4,
    parameter SUM_W = 27
) (
    input                       clk,
    input                       tick,
    input  [          G*24-1:0] s_err,
    input  [G*2*`DSC_WIN_W-1:0] s_sample,
    input  [       2*SUM_W-1:0] s_offset,
    output [       2*SUM_W-1:0] m_grad
);

  localparam EW = 12;
  localparam WW = `DSC_WIN_W;
  localparam SHIFT = `DSC_CD_W - WW;
  localparam PROD_W = EW + WW + 1;
  localparam GROUPS = (G + 1) / 2;
  localparam GROUP_W = PROD_W + 2;

  // The conjugate of a window sample q with its midpoint is
  // 2^(SHIFT-1)·(2·(qr + j·~qi) + 1 + j). The products take qr + j·~qi, and the
  // constant part, the same for every tap of a filter, arrives in s_offset.
  reg signed [  EW-1:0] err_re   [0:G-1];
  reg signed [  EW-1:0] err_im   [0:G-1];
  reg signed [  WW-1:0] conj_re  [0:G-1];
  reg signed [  WW-1:0] conj_im  [0:G-1];
  reg signed [    EW:0] err_sum  [0:G-1];
  reg signed [    WW:0] conj_diff[0:G-1];
  reg signed [    WW:0] conj_sum [0:G-1];
  reg        [  3*EW:0] err_form [0:G-1];
  reg        [3*WW+1:0] conj_form[0:G-1];

  always @* begin : operand_loop
    integer g;
    for (g = 0; g < G; g = g + 1) begin
      err_re[g]    = s_err[g*24+:EW];
      err_im[g]    = s_err[g*24+EW+:EW];
      conj_re[g]   = s_sample[2*g*WW+:WW];
      conj_im[g]   = ~s_sample[(2*g+1)*WW+:WW];
      err_sum[g]   = {err_re[g][EW-1], err_re[g]} + {err_im[g][EW-1], err_im[g]};
      conj_diff[g] = {conj_im[g][WW-1], conj_im[g]} - {conj_re[g][WW-1], conj_re[g]};
      conj_sum[g]  = {conj_re[g][WW-1], conj_re[g]} + {conj_im[g][WW-1], conj_im[g]};
      err_form[g]  = {err_sum[g], err_im[g], err_re[g]};
      conj_form[g] = {conj_sum[g], conj_diff[g], conj_re[g]};
    end
  end

  wire [G*3*PROD_W-1:0] products;

  genvar n;
  generate
    for (n = 0; n < G; n = n + 1) begin : g_symbol
      dsc_cmul #(
          .A_W(EW),
          .B_W(WW)
      ) u_cmul (
          .clk      (clk),
          .tick     (tick),
          .s_a      (err_form[n]),
          .s_b      (conj_form[n]),
          .m_product(products[n*3*PROD_W+:3*PROD_W])
      );
    end
  endgenerate

  // two symbols per sum: real part k1 - k3, imaginary part k1 + k2
  reg signed [GROUP_W-1:0] group_re_next[0:GROUPS-1];
  reg signed [GROUP_W-1:0] group_im_next[0:GROUPS-1];
  reg signed [GROUP_W-1:0] group_re_reg [0:GROUPS-1];
  reg signed [GROUP_W-1:0] group_im_reg [0:GROUPS-1];

  always @* begin : group_sum_loop
    integer g;
    integer t;
    reg signed [PROD_W-1:0] k1;
    reg signed [PROD_W-1:0] k2;
    reg signed [PROD_W-1:0] k3;
    for (g = 0; g < GROUPS; g = g + 1) begin
      group_re_next[g] = 0;
      group_im_next[g] = 0;
      for (t = 2 * g; t < 2 * g + 2; t = t + 1) begin
        if (t < G) begin
          k1 = products[(3*t+0)*PROD_W+:PROD_W];
          k2 = products[(3*t+1)*PROD_W+:PROD_W];
          k3 = products[(3*t+2)*PROD_W+:PROD_W];
          group_re_next[g] = group_re_next[g] + {{2{k1[PROD_W-1]}}, k1} - {{2{k3[PROD_W-1]}}, k3};
          group_im_next[g] = group_im_next[g] + {{2{k1[PROD_W-1]}}, k1} + {{2{k2[PROD_W-1]}}, k2};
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

  // total, scaled to the sample, plus the offset of the filter
  reg signed [SUM_W-1:0] sum_re_next;
  reg signed [SUM_W-1:0] sum_im_next;
  reg signed [SUM_W-1:0] sum_re_reg;
  reg signed [SUM_W-1:0] sum_im_reg;

  always @* begin : total_loop
    integer g;
    reg signed [SUM_W-1:0] group_re;
    reg signed [SUM_W-1:0] group_im;
    group_re = 0;
    group_im = 0;
    for (g = 0; g < GROUPS; g = g + 1) begin
      group_re = group_re + {{(SUM_W - GROUP_W) {group_re_reg[g][GROUP_W-1]}}, group_re_reg[g]};
      group_im = group_im + {{(SUM_W - GROUP_W) {group_im_reg[g][GROUP_W-1]}}, group_im_reg[g]};
    end
    sum_re_next = (group_re <<< SHIFT) + $signed(s_offset[SUM_W-1:0]);
    sum_im_next = (group_im <<< SHIFT) + $signed(s_offset[2*SUM_W-1:SUM_W]);
  end

  always @(posedge clk) begin
    if (tick) begin
      sum_re_reg <= sum_re_next;
      sum_im_reg <= sum_im_next;
    end
  end

  assign m_grad = {sum_im_reg, sum_re_reg};

endmodule
