`include "dsc_defs.vh"

module dsc_fft_round #(
    parameter COUNT    = 256,
    parameter IN_W     = 24,
    parameter SHIFT    = 10,
    parameter OUT_W    = 14,
    parameter SUBTRACT = 0,
    parameter SATURATE = 1
) (
    input      [ COUNT*IN_W-1:0] addend_a,
    input      [ COUNT*IN_W-1:0] addend_b,
    output reg [COUNT*OUT_W-1:0] result
);

  // rnd(a +- b): round half away from zero, then saturate
  localparam EXT_W = IN_W + 2;
  localparam ROUND_W = EXT_W - SHIFT;
  localparam WIDE_W = (ROUND_W > OUT_W ? ROUND_W : OUT_W) + 1;
  localparam integer HALF_VALUE = (SHIFT > 0) ? (1 << (SHIFT - 1)) : 0;
  localparam integer MASK_VALUE = (1 << SHIFT) - 1;
  localparam [EXT_W-1:0] HALF = HALF_VALUE[EXT_W-1:0];
  localparam [EXT_W-1:0] LOW_MASK = MASK_VALUE[EXT_W-1:0];
  localparam [EXT_W-1:0] CARRY = {{(EXT_W - 1) {1'b0}}, SUBTRACT != 0};
  localparam signed [WIDE_W-1:0] MAX_VALUE = {{(WIDE_W - OUT_W + 1) {1'b0}}, {(OUT_W - 1) {1'b1}}};
  localparam signed [WIDE_W-1:0] MIN_VALUE = ~MAX_VALUE;

  integer                  k;

  reg        [  EXT_W-1:0] a_ext;
  reg        [  EXT_W-1:0] b_term;
  reg        [  EXT_W-1:0] biased;
  reg signed [ROUND_W-1:0] high;
  reg                      step;
  reg signed [ WIDE_W-1:0] rounded;

  // the half is added with the operands, so only one carry chain is long
  always @* begin
    for (k = 0; k < COUNT; k = k + 1) begin
      a_ext  = {{2{addend_a[k*IN_W+IN_W-1]}}, addend_a[k*IN_W+:IN_W]};
      b_term = {{2{addend_b[k*IN_W+IN_W-1]}}, addend_b[k*IN_W+:IN_W]};
      if (SUBTRACT != 0) b_term = ~b_term;
      biased = a_ext + b_term + HALF + CARRY;
      high = biased[EXT_W-1:SHIFT];

      // an exact half of a negative value was rounded up, so step it down
      step = (SHIFT > 0) && ((biased & LOW_MASK) == {EXT_W{1'b0}}) && (high <= 0);
      rounded = {{(WIDE_W - ROUND_W) {high[ROUND_W-1]}}, high};
      if (step) rounded = rounded - 1'b1;

      if (SATURATE != 0 && rounded > MAX_VALUE) rounded = MAX_VALUE;
      else if (SATURATE != 0 && rounded < MIN_VALUE) rounded = MIN_VALUE;
      result[k*OUT_W+:OUT_W] = rounded[OUT_W-1:0];
    end
  end

endmodule
