`include "dsc_defs.vh"

module dsc_fe_stat #(
    parameter P = 160
) (
    input             clk,
    input             tick,
    // only every STRIDE-th sample is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  [P*10-1:0] s_i,
    input  [P*10-1:0] s_q,
    /* verilator lint_on UNUSEDSIGNAL */
    output [    25:0] m_ii,
    output [    25:0] m_qq,
    output [    25:0] m_iq
);

  localparam IN_W = 10;
  localparam SUBSET = 16;
  localparam STRIDE = P / SUBSET;
  localparam SUM_W = 2 * IN_W + 4;
  localparam DELAY = 5;

  // subset of every STRIDE-th sample
  wire [SUBSET*IN_W-1:0] subset_i;
  wire [SUBSET*IN_W-1:0] subset_q;

  genvar j;
  generate
    for (j = 0; j < SUBSET; j = j + 1) begin : g_subset
      assign subset_i[j*IN_W+:IN_W] = s_i[j*STRIDE*IN_W+:IN_W];
      assign subset_q[j*IN_W+:IN_W] = s_q[j*STRIDE*IN_W+:IN_W];
    end
  endgenerate

  // sums of products, ii, qq and iq in that order
  wire [3*SUM_W-1:0] sum;

  dsc_fe_dot #(
      .IN_W(IN_W)
  ) u_dot_ii (
      .clk    (clk),
      .tick   (tick),
      .s_left (subset_i),
      .s_right(subset_i),
      .m_sum  (sum[0*SUM_W+:SUM_W])
  );

  dsc_fe_dot #(
      .IN_W(IN_W)
  ) u_dot_qq (
      .clk    (clk),
      .tick   (tick),
      .s_left (subset_q),
      .s_right(subset_q),
      .m_sum  (sum[1*SUM_W+:SUM_W])
  );

  dsc_fe_dot #(
      .IN_W(IN_W)
  ) u_dot_iq (
      .clk    (clk),
      .tick   (tick),
      .s_left (subset_i),
      .s_right(subset_q),
      .m_sum  (sum[2*SUM_W+:SUM_W])
  );

  // delay to meet the power of the same word
  reg [DELAY*3*SUM_W-1:0] delay_reg;

  always @(posedge clk) begin
    if (tick) delay_reg <= {delay_reg[0+:(DELAY-1)*3*SUM_W], sum};
  end

  // the samples are in half lsb and the sums in quarter lsb squared
  assign m_ii = {delay_reg[(DELAY-1)*3*SUM_W+0*SUM_W+:SUM_W], 2'b00};
  assign m_qq = {delay_reg[(DELAY-1)*3*SUM_W+1*SUM_W+:SUM_W], 2'b00};
  assign m_iq = {delay_reg[(DELAY-1)*3*SUM_W+2*SUM_W+:SUM_W], 2'b00};

endmodule
