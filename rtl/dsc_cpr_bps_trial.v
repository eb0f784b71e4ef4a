`include "dsc_defs.vh"

module dsc_cpr_bps_trial #(
    parameter                      IN_W    = 10,
    parameter                      TRIAL_W = 10,
    parameter signed [TRIAL_W-1:0] COS     = 256,
    parameter signed [TRIAL_W-1:0] SIN     = 0
) (
    input                    clk,
    input                    tick,
    input  signed [IN_W-1:0] s_re,
    input  signed [IN_W-1:0] s_im,
    input         [     8:0] s_level,
    input         [    10:0] s_level3,
    output        [    10:0] m_dist
);

  localparam SHIFT = TRIAL_W - 2;
  localparam SUM_W = IN_W + TRIAL_W + 1;
  localparam signed [SUM_W-1:0] COS_W = {{(SUM_W - TRIAL_W) {COS[TRIAL_W-1]}}, COS};
  localparam signed [SUM_W-1:0] SIN_W = {{(SUM_W - TRIAL_W) {SIN[TRIAL_W-1]}}, SIN};
  localparam signed [SUM_W-1:0] HALF = 1 << (SHIFT - 1);

  // rotation by the constant entry
  wire signed [SUM_W-1:0] re_wide = {{(SUM_W - IN_W) {s_re[IN_W-1]}}, s_re};
  wire signed [SUM_W-1:0] im_wide = {{(SUM_W - IN_W) {s_im[IN_W-1]}}, s_im};

  // the rounded sums stay within 11 bits after the shift
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SUM_W-1:0] rot_re = re_wide * COS_W + im_wide * SIN_W + HALF;
  wire signed [SUM_W-1:0] rot_im = im_wide * COS_W - re_wide * SIN_W + HALF;
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed [10:0] trial_re_reg;
  reg signed [10:0] trial_im_reg;

  always @(posedge clk) begin
    if (tick) begin
      trial_re_reg <= rot_re[SHIFT+:11];
      trial_im_reg <= rot_im[SHIFT+:11];
    end
  end

  // distance of each component to the nearest level
  // the magnitude is kept in one's complement and its sign bit enters the
  // subtractions as a carry, which keeps the slicer to two adder delays
  function [6:0] deviation;
    input signed [10:0] value;
    input [8:0] level;
    input [10:0] level3;
    reg [10:0] folded;
    reg [12:0] carry;
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [12:0] boundary;
    /* verilator lint_on UNUSEDSIGNAL */
    reg signed [12:0] inner;
    reg signed [12:0] outer;
    reg signed [12:0] offset;
    reg [12:0] flipped;
    begin
      folded = value[10] ? ~value : value;
      carry = {12'd0, value[10]};
      boundary = {2'b00, folded} + carry - {3'b000, level, 1'b0};
      inner = {2'b00, folded} + carry - {4'b0000, level};
      outer = {2'b00, folded} + carry - {2'b00, level3};
      offset = boundary[12] ? inner : outer;
      flipped = offset[12] ? ~offset : offset;
      if (offset[12] ? (flipped > 13'd126) : (flipped > 13'd127)) deviation = 7'd127;
      else deviation = flipped[6:0] + {6'd0, offset[12]};
    end
  endfunction

  reg [6:0] dev_re_reg;
  reg [6:0] dev_im_reg;

  always @(posedge clk) begin
    if (tick) begin
      dev_re_reg <= deviation(trial_re_reg, s_level, s_level3);
      dev_im_reg <= deviation(trial_im_reg, s_level, s_level3);
    end
  end

  // squared distance, four fraction bits dropped
  wire [13:0] square_re = dev_re_reg * dev_re_reg;
  wire [13:0] square_im = dev_im_reg * dev_im_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [14:0] square_sum = {1'b0, square_re} + {1'b0, square_im};
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [10:0] dist_reg;

  always @(posedge clk) begin
    if (tick) dist_reg <= square_sum[14:4];
  end

  assign m_dist = dist_reg;

endmodule
