`include "dsc_defs.vh"

module dsc_mimo_fir #(
    parameter TAPS = 15
) (
    input                                   clk,
    input                                   tick,
    input  [      TAPS*(3*`DSC_CD_W+1)-1:0] s_win_x,
    input  [      TAPS*(3*`DSC_CD_W+1)-1:0] s_win_y,
    input  [TAPS*(3*`DSC_MIMO_TAP_W+2)-1:0] s_tap_x,
    input  [TAPS*(3*`DSC_MIMO_TAP_W+2)-1:0] s_tap_y,
    output [               2*`DSC_EQ_W-1:0] m_out
);

  localparam SW = `DSC_CD_W;
  localparam TW = `DSC_MIMO_TAP_W;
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
  localparam ONE_SHIFT = TW - 2;
  localparam signed [ACC_W-1:0] HALF = 1 << (ONE_SHIFT - 1);
  localparam signed [ACC_W-1:0] OUT_MAX = (1 << (OW - 1)) - 1;
  localparam signed [ACC_W-1:0] OUT_MIN = -(1 << (OW - 1));

  // one complex product per term, x terms first
  wire [2*TAPS*SAMPLE_W-1:0] windows = {s_win_y, s_win_x};
  wire [   2*TAPS*TAP_W-1:0] taps = {s_tap_y, s_tap_x};
  wire [ TERMS*3*PROD_W-1:0] products;

  genvar n;
  generate
    for (n = 0; n < TERMS; n = n + 1) begin : g_term
      dsc_cmul #(
          .A_W(SW),
          .B_W(TW)
      ) u_cmul (
          .clk      (clk),
          .tick     (tick),
          .s_a      (windows[n*SAMPLE_W+:SAMPLE_W]),
          .s_b      (taps[n*TAP_W+:TAP_W]),
          .m_product(products[n*3*PROD_W+:3*PROD_W])
      );
    end
  endgenerate

  // two complex terms per four-operand sum
  localparam PAD = PAIR_W - PROD_W;

  reg signed [PAIR_W-1:0] k1_ext[0:TERMS-1];
  reg signed [PAIR_W-1:0] k2_ext[0:TERMS-1];
  reg signed [PAIR_W-1:0] k3_ext[0:TERMS-1];
  reg signed [PAIR_W-1:0] pair_re_reg[0:PAIRS-1];
  reg signed [PAIR_W-1:0] pair_im_reg[0:PAIRS-1];

  always @* begin : extend_loop
    integer t;
    reg [PROD_W-1:0] k1;
    reg [PROD_W-1:0] k2;
    reg [PROD_W-1:0] k3;
    for (t = 0; t < TERMS; t = t + 1) begin
      k1 = products[(3*t+0)*PROD_W+:PROD_W];
      k2 = products[(3*t+1)*PROD_W+:PROD_W];
      k3 = products[(3*t+2)*PROD_W+:PROD_W];
      k1_ext[t] = {{PAD{k1[PROD_W-1]}}, k1};
      k2_ext[t] = {{PAD{k2[PROD_W-1]}}, k2};
      k3_ext[t] = {{PAD{k3[PROD_W-1]}}, k3};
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
  wire signed [ACC_W-1:0] round_re = (acc_re_reg + HALF) >>> ONE_SHIFT;
  wire signed [ACC_W-1:0] round_im = (acc_im_reg + HALF) >>> ONE_SHIFT;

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
