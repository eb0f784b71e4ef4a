`include "dsc_defs.vh"

module dsc_fe_dot #(
    parameter IN_W = 11
) (
    input                clk,
    input                tick,
    input  [16*IN_W-1:0] s_left,
    input  [16*IN_W-1:0] s_right,
    output [ 2*IN_W+3:0] m_sum
);

  localparam COUNT = 16;
  localparam PROD_W = 2 * IN_W;
  localparam SUM_W = PROD_W + 4;

  integer j;

  // products
  reg [COUNT*PROD_W-1:0] prod_next;
  reg [COUNT*PROD_W-1:0] prod_reg;
  reg signed [PROD_W-1:0] wide_left;
  reg signed [PROD_W-1:0] wide_right;

  always @* begin
    for (j = 0; j < COUNT; j = j + 1) begin
      wide_left = {{(PROD_W - IN_W) {s_left[j*IN_W+IN_W-1]}}, s_left[j*IN_W+:IN_W]};
      wide_right = {{(PROD_W - IN_W) {s_right[j*IN_W+IN_W-1]}}, s_right[j*IN_W+:IN_W]};
      prod_next[j*PROD_W+:PROD_W] = wide_left * wide_right;
    end
  end

  // adder tree, one level per stage
  reg [8*(PROD_W+1)-1:0] sum1_next;
  reg [8*(PROD_W+1)-1:0] sum1_reg;
  reg [4*(PROD_W+2)-1:0] sum2_next;
  reg [4*(PROD_W+2)-1:0] sum2_reg;
  reg [2*(PROD_W+3)-1:0] sum3_next;
  reg [2*(PROD_W+3)-1:0] sum3_reg;
  reg [       SUM_W-1:0] sum4_next;
  reg [       SUM_W-1:0] sum4_reg;

  always @* begin
    for (j = 0; j < 8; j = j + 1)
    sum1_next[j*(PROD_W+1)+:PROD_W+1] =
        add_signed1(prod_reg[(2*j)*PROD_W+:PROD_W], prod_reg[(2*j+1)*PROD_W+:PROD_W]);
    for (j = 0; j < 4; j = j + 1)
    sum2_next[j*(PROD_W+2)+:PROD_W+2] =
        add_signed2(sum1_reg[(2*j)*(PROD_W+1)+:PROD_W+1], sum1_reg[(2*j+1)*(PROD_W+1)+:PROD_W+1]);
    for (j = 0; j < 2; j = j + 1)
    sum3_next[j*(PROD_W+3)+:PROD_W+3] =
        add_signed3(sum2_reg[(2*j)*(PROD_W+2)+:PROD_W+2], sum2_reg[(2*j+1)*(PROD_W+2)+:PROD_W+2]);
    sum4_next = add_signed4(sum3_reg[0+:PROD_W+3], sum3_reg[PROD_W+3+:PROD_W+3]);
  end

  always @(posedge clk) begin
    if (tick) begin
      prod_reg <= prod_next;
      sum1_reg <= sum1_next;
      sum2_reg <= sum2_next;
      sum3_reg <= sum3_next;
      sum4_reg <= sum4_next;
    end
  end

  assign m_sum = sum4_reg;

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
