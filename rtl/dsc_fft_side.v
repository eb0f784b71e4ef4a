module dsc_fft_side #(
    parameter DEPTH  = 2,
    parameter SIDE_W = 1
) (
    input                   clk,
    input                   rst,
    input                   tick,
    input                   s_valid,
    input  [           2:0] s_seq,
    input  [    SIDE_W-1:0] s_side,
    output [     DEPTH-1:0] m_valid,
    output [           2:0] m_seq,
    output [    SIDE_W-1:0] m_side
);

  // valid, row number and side of a row, stage d in slot d
  localparam INFO_W = 3 + SIDE_W;

  integer                d;
  reg [       DEPTH-1:0] valid_reg;
  reg [DEPTH*INFO_W-1:0] info_reg;

  always @(posedge clk) begin
    if (rst) valid_reg <= {DEPTH{1'b0}};
    else if (tick) valid_reg <= {valid_reg[DEPTH-2:0], s_valid};
  end

  always @(posedge clk) begin
    if (rst) begin
      info_reg <= {DEPTH * INFO_W{1'b0}};
    end else begin
      if (tick && s_valid) info_reg[INFO_W-1:0] <= {s_side, s_seq};
      for (d = 1; d < DEPTH; d = d + 1) begin
        if (tick && valid_reg[d-1]) info_reg[d*INFO_W+:INFO_W] <= info_reg[(d-1)*INFO_W+:INFO_W];
      end
    end
  end

  assign m_valid = valid_reg;
  assign m_seq   = info_reg[(DEPTH-1)*INFO_W+:3];
  assign m_side  = info_reg[(DEPTH-1)*INFO_W+3+:SIDE_W];

endmodule
