`include "dsc_defs.vh"

module dsc_mimo_fir #(
    parameter TAPS = 15
) (
    input                              clk,
    input                              tick,
    input  [ TAPS*(3*`DSC_CD_W+1)-1:0] s_win_x,
    input  [ TAPS*(3*`DSC_CD_W+1)-1:0] s_win_y,
    input  [TAPS*(3*`DSC_TAP_W+2)-1:0] s_tap_x,
    input  [TAPS*(3*`DSC_TAP_W+2)-1:0] s_tap_y,
    output [          2*`DSC_EQ_W-1:0] m_out
);

  localparam SW = `DSC_CD_W;
  localparam TW = `DSC_TAP_W;
  localparam OW = `DSC_EQ_W;
  localparam SAMPLE_W = 3 * SW + 1;
  localparam TAP_W = 3 * TW + 2;
  localparam PROD_W = SW + TW + 1;
  localparam TERMS = 2 * TAPS;
  localparam PAIRS = TAPS;
  localparam QUADS = (PAIRS + 3) / 4;
  localparam PAIR_W = PROD_W + 2;
  localparam QUAD_W = PAIR_W + 2;
  localparam ACC_W = QUAD_W + 2;
  localparam signed [ACC_W-1:0] HALF = 512;
  localparam signed [ACC_W-1:0] OUT_MAX = (1 << (OW - 1)) - 1;
  localparam signed [ACC_W-1:0] OUT_MIN = -(1 << (OW - 1));

  // operands, x terms first; a sample is {re + im, im, re}, a tap {re + im, im - re, re}
  reg signed [SW-1:0] sample_re [0:TERMS-1];
  reg signed [SW-1:0] sample_im [0:TERMS-1];
  reg signed [  SW:0] sample_sum[0:TERMS-1];
  reg signed [TW-1:0] tap_re    [0:TERMS-1];
  reg signed [  TW:0] tap_diff  [0:TERMS-1];
  reg signed [  TW:0] tap_sum   [0:TERMS-1];

  always @* begin : operand_loop
    integer t;
    for (t = 0; t < TAPS; t = t + 1) begin
      sample_re[t]       = s_win_x[t*SAMPLE_W+:SW];
      sample_im[t]       = s_win_x[t*SAMPLE_W+SW+:SW];
      sample_sum[t]      = s_win_x[t*SAMPLE_W+2*SW+:SW+1];
      tap_re[t]          = s_tap_x[t*TAP_W+:TW];
      tap_diff[t]        = s_tap_x[t*TAP_W+TW+:TW+1];
      tap_sum[t]         = s_tap_x[t*TAP_W+2*TW+1+:TW+1];
      sample_re[t+TAPS]  = s_win_y[t*SAMPLE_W+:SW];
      sample_im[t+TAPS]  = s_win_y[t*SAMPLE_W+SW+:SW];
      sample_sum[t+TAPS] = s_win_y[t*SAMPLE_W+2*SW+:SW+1];
      tap_re[t+TAPS]     = s_tap_y[t*TAP_W+:TW];
      tap_diff[t+TAPS]   = s_tap_y[t*TAP_W+TW+:TW+1];
      tap_sum[t+TAPS]    = s_tap_y[t*TAP_W+2*TW+1+:TW+1];
    end
  end

  // three products per complex term: real part k1 - k3, imaginary part k1 + k2
  reg signed [PROD_W-1:0] k1_reg[0:TERMS-1];
  reg signed [PROD_W-1:0] k2_reg[0:TERMS-1];
  reg signed [PROD_W-1:0] k3_reg[0:TERMS-1];

  always @(posedge clk) begin : product_loop
    integer t;
    if (tick) begin
      for (t = 0; t < TERMS; t = t + 1) begin
        k1_reg[t] <= sample_sum[t] * tap_re[t];
        k2_reg[t] <= sample_re[t] * tap_diff[t];
        k3_reg[t] <= sample_im[t] * tap_sum[t];
      end
    end
  end

  // two complex terms per four-operand sum
  localparam PAD = PAIR_W - PROD_W;

  reg signed [PAIR_W-1:0] k1_ext[0:TERMS-1];
  reg signed [PAIR_W-1:0] k2_ext[0:TERMS-1];
  reg signed [PAIR_W-1:0] k3_ext[0:TERMS-1];
  reg signed [PAIR_W-1:0] pair_re_reg[0:PAIRS-1];
  reg signed [PAIR_W-1:0] pair_im_reg[0:PAIRS-1];

  always @* begin : extend_loop
    integer t;
    for (t = 0; t < TERMS; t = t + 1) begin
      k1_ext[t] = {{PAD{k1_reg[t][PROD_W-1]}}, k1_reg[t]};
      k2_ext[t] = {{PAD{k2_reg[t][PROD_W-1]}}, k2_reg[t]};
      k3_ext[t] = {{PAD{k3_reg[t][PROD_W-1]}}, k3_reg[t]};
    end
  end

  always @(posedge clk) begin : pair_loop
    integer g;
    if (tick) begin
      for (g = 0; g < PAIRS; g = g + 1) begin
        pair_re_reg[g] <= k1_ext[2*g] - k3_ext[2*g] + k1_ext[2*g+1] - k3_ext[2*g+1];
        pair_im_reg[g] <= k1_ext[2*g] + k2_ext[2*g] + k1_ext[2*g+1] + k2_ext[2*g+1];
      end
    end
  end

  // four pairs per sum
  reg signed [QUAD_W-1:0] quad_re_next[0:QUADS-1];
  reg signed [QUAD_W-1:0] quad_im_next[0:QUADS-1];
  reg signed [QUAD_W-1:0] quad_re_reg [0:QUADS-1];
  reg signed [QUAD_W-1:0] quad_im_reg [0:QUADS-1];

  always @* begin : quad_sum_loop
    integer g;
    integer t;
    for (g = 0; g < QUADS; g = g + 1) begin
      quad_re_next[g] = 0;
      quad_im_next[g] = 0;
      for (t = 4 * g; t < 4 * g + 4; t = t + 1) begin
        if (t < PAIRS) begin
          quad_re_next[g] = quad_re_next[g] + {{2{pair_re_reg[t][PAIR_W-1]}}, pair_re_reg[t]};
          quad_im_next[g] = quad_im_next[g] + {{2{pair_im_reg[t][PAIR_W-1]}}, pair_im_reg[t]};
        end
      end
    end
  end

  always @(posedge clk) begin : quad_loop
    integer g;
    if (tick) begin
      for (g = 0; g < QUADS; g = g + 1) begin
        quad_re_reg[g] <= quad_re_next[g];
        quad_im_reg[g] <= quad_im_next[g];
      end
    end
  end

  // final sum
  reg signed [ACC_W-1:0] acc_re_next;
  reg signed [ACC_W-1:0] acc_im_next;
  reg signed [ACC_W-1:0] acc_re_reg;
  reg signed [ACC_W-1:0] acc_im_reg;

  always @* begin : acc_loop
    integer g;
    acc_re_next = 0;
    acc_im_next = 0;
    for (g = 0; g < QUADS; g = g + 1) begin
      acc_re_next = acc_re_next + {{2{quad_re_reg[g][QUAD_W-1]}}, quad_re_reg[g]};
      acc_im_next = acc_im_next + {{2{quad_im_reg[g][QUAD_W-1]}}, quad_im_reg[g]};
    end
  end

  always @(posedge clk) begin
    if (tick) begin
      acc_re_reg <= acc_re_next;
      acc_im_reg <= acc_im_next;
    end
  end

  // round half up and saturate
  wire signed [ACC_W-1:0] round_re = (acc_re_reg + HALF) >>> 10;
  wire signed [ACC_W-1:0] round_im = (acc_im_reg + HALF) >>> 10;

  reg signed [OW-1:0] out_re_reg;
  reg signed [OW-1:0] out_im_reg;

  always @(posedge clk) begin
    if (tick) begin
      if (round_re > OUT_MAX) out_re_reg <= OUT_MAX[OW-1:0];
      else if (round_re < OUT_MIN) out_re_reg <= OUT_MIN[OW-1:0];
      else out_re_reg <= round_re[OW-1:0];

      if (round_im > OUT_MAX) out_im_reg <= OUT_MAX[OW-1:0];
      else if (round_im < OUT_MIN) out_im_reg <= OUT_MIN[OW-1:0];
      else out_im_reg <= round_im[OW-1:0];
    end
  end

  assign m_out = {out_im_reg, out_re_reg};

endmodule
