`include "dsc_defs.vh"

module dsc_fe_stat #(
    parameter P = 160
) (
    input             clk,
    input             tick,
    input  [P*11-1:0] s_i,
    input  [P*11-1:0] s_q,
    output [    25:0] m_ii,
    output [    25:0] m_qq,
    output [    25:0] m_iq
);

  localparam IN_W = 11;
  localparam SUBSET = 16;
  localparam STRIDE = P / SUBSET;
  localparam PROD_W = 2 * IN_W;
  localparam SUM_W = PROD_W + 4;
  localparam DELAY = 6;

  integer j;
  integer m;

  // products of the subset, ii, qq and iq in that order
  reg  [3*SUBSET*PROD_W-1:0] prod_next;
  reg  [3*SUBSET*PROD_W-1:0] prod_reg;
  reg  signed [   PROD_W-1:0] in_i;
  reg  signed [   PROD_W-1:0] in_q;

  always @* begin
    for (j = 0; j < SUBSET; j = j + 1) begin
      in_i = {{(PROD_W - IN_W) {s_i[j*STRIDE*IN_W+IN_W-1]}}, s_i[j*STRIDE*IN_W+:IN_W]};
      in_q = {{(PROD_W - IN_W) {s_q[j*STRIDE*IN_W+IN_W-1]}}, s_q[j*STRIDE*IN_W+:IN_W]};
      prod_next[(0*SUBSET+j)*PROD_W+:PROD_W] = in_i * in_i;
      prod_next[(1*SUBSET+j)*PROD_W+:PROD_W] = in_q * in_q;
      prod_next[(2*SUBSET+j)*PROD_W+:PROD_W] = in_i * in_q;
    end
  end

  // adder trees, one level per stage
  reg [3*8*(PROD_W+1)-1:0] sum1_next;
  reg [3*8*(PROD_W+1)-1:0] sum1_reg;
  reg [3*4*(PROD_W+2)-1:0] sum2_next;
  reg [3*4*(PROD_W+2)-1:0] sum2_reg;
  reg [3*2*(PROD_W+3)-1:0] sum3_next;
  reg [3*2*(PROD_W+3)-1:0] sum3_reg;
  reg [       3*SUM_W-1:0] sum4_next;

  always @* begin
    for (m = 0; m < 3; m = m + 1) begin
      for (j = 0; j < 8; j = j + 1)
      sum1_next[(m*8+j)*(PROD_W+1)+:PROD_W+1] = add_signed1(
          prod_reg[(m*SUBSET+2*j)*PROD_W+:PROD_W], prod_reg[(m*SUBSET+2*j+1)*PROD_W+:PROD_W]);
      for (j = 0; j < 4; j = j + 1)
      sum2_next[(m*4+j)*(PROD_W+2)+:PROD_W+2] = add_signed2(
          sum1_reg[(m*8+2*j)*(PROD_W+1)+:PROD_W+1], sum1_reg[(m*8+2*j+1)*(PROD_W+1)+:PROD_W+1]);
      for (j = 0; j < 2; j = j + 1)
      sum3_next[(m*2+j)*(PROD_W+3)+:PROD_W+3] = add_signed3(
          sum2_reg[(m*4+2*j)*(PROD_W+2)+:PROD_W+2], sum2_reg[(m*4+2*j+1)*(PROD_W+2)+:PROD_W+2]);
      sum4_next[m*SUM_W+:SUM_W] =
          add_signed4(sum3_reg[(m*2)*(PROD_W+3)+:PROD_W+3], sum3_reg[(m*2+1)*(PROD_W+3)+:PROD_W+3]);
    end
  end

  // delay to meet the power of the same word
  reg [DELAY*3*SUM_W-1:0] delay_reg;

  always @(posedge clk) begin
    if (tick) begin
      prod_reg  <= prod_next;
      sum1_reg  <= sum1_next;
      sum2_reg  <= sum2_next;
      sum3_reg  <= sum3_next;
      delay_reg <= {delay_reg[0+:(DELAY-1)*3*SUM_W], sum4_next};
    end
  end

  assign m_ii = delay_reg[(DELAY-1)*3*SUM_W+0*SUM_W+:SUM_W];
  assign m_qq = delay_reg[(DELAY-1)*3*SUM_W+1*SUM_W+:SUM_W];
  assign m_iq = delay_reg[(DELAY-1)*3*SUM_W+2*SUM_W+:SUM_W];

  function automatic [PROD_W:0] add_signed1;
    input [PROD_W-1:0] left;
    input [PROD_W-1:0] right;
    add_signed1 = {left[PROD_W-1], left} + {right[PROD_W-1], right};
  endfunction

  function automatic [PROD_W+1:0] add_signed2;
    input [PROD_W:0] left;
    input [PROD_W:0] right;
    add_signed2 = {left[PROD_W], left} + {right[PROD_W], right};
  endfunction

  function automatic [PROD_W+2:0] add_signed3;
    input [PROD_W+1:0] left;
    input [PROD_W+1:0] right;
    add_signed3 = {left[PROD_W+1], left} + {right[PROD_W+1], right};
  endfunction

  function automatic [PROD_W+3:0] add_signed4;
    input [PROD_W+2:0] left;
    input [PROD_W+2:0] right;
    add_signed4 = {left[PROD_W+2], left} + {right[PROD_W+2], right};
  endfunction

endmodule
