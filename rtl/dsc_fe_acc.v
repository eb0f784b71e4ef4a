`include "dsc_defs.vh"

module dsc_fe_acc #(
    parameter IN_W  = 26,
    parameter ACC_W = 57,
    parameter LO_W  = 28
) (
    input              clk,
    input              rst,
    input              enable,
    input              start,
    input  [ IN_W-1:0] s_value,
    output [ACC_W-1:0] m_sum
);

  localparam HI_W = ACC_W - LO_W;

  // the carry out of the low half is added to the high half one word later,
  // so no add in the loop is wider than the halves
  wire [LO_W-1:0] in_low = {{(LO_W - IN_W) {s_value[IN_W-1]}}, s_value};
  wire [HI_W-1:0] in_high = {HI_W{s_value[IN_W-1]}};
  reg  [LO_W-1:0] low_reg;
  reg             carry_reg;
  reg  [HI_W-1:0] high_reg;
  wire [  LO_W:0] low_sum = {1'b0, low_reg} + {1'b0, in_low};

  always @(posedge clk) begin
    if (rst) begin
      low_reg   <= {LO_W{1'b0}};
      carry_reg <= 1'b0;
      high_reg  <= {HI_W{1'b0}};
    end else if (enable) begin
      if (start) begin
        low_reg   <= in_low;
        carry_reg <= 1'b0;
        high_reg  <= in_high;
      end else begin
        low_reg   <= low_sum[LO_W-1:0];
        carry_reg <= low_sum[LO_W];
        high_reg  <= high_reg + in_high + {{(HI_W - 1) {1'b0}}, carry_reg};
      end
    end
  end

  assign m_sum = {high_reg + {{(HI_W - 1) {1'b0}}, carry_reg}, low_reg};

endmodule
