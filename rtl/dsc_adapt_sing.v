`include "dsc_defs.vh"

module dsc_adapt_sing (
    input                                   clk,
    input                                   tick,
    input  [2*`DSC_NUM_TAPS*`DSC_TAP_W-1:0] s_tap,
    output [                          26:0] m_metric
);

  localparam TW = `DSC_TAP_W;
  localparam TAPS = 15;
  localparam FILTERS = 4;
  localparam PARTS = 2 * FILTERS;
  localparam QUADS = (TAPS + 3) / 4;
  localparam QUAD_W = TW + 2;
  localparam SUM_W = TW + 4;
  localparam A_W = SUM_W - 4;
  localparam PROD_W = 2 * A_W;
  localparam DET_W = PROD_W + 2;
  localparam METRIC_W = 27;


  // partial tap sums, part 2f is the real and 2f+1 the imaginary sum of filter f
  reg signed [QUAD_W-1:0] quad_next[0:PARTS*QUADS-1];
  reg signed [QUAD_W-1:0] quad_reg[0:PARTS*QUADS-1];
  reg signed [TW-1:0] tap_re;
  reg signed [TW-1:0] tap_im;

  always @* begin : quad_sum_loop
    integer f;
    integer q;
    integer j;
    tap_re = {TW{1'b0}};
    tap_im = {TW{1'b0}};
    for (f = 0; f < FILTERS; f = f + 1) begin
      for (q = 0; q < QUADS; q = q + 1) begin
        quad_next[2*f*QUADS+q]     = 0;
        quad_next[(2*f+1)*QUADS+q] = 0;
        for (j = 4 * q; j < 4 * q + 4; j = j + 1) begin
          if (j < TAPS) begin
            tap_re = s_tap[2*(15*f+j)*TW+:TW];
            tap_im = s_tap[(2*(15*f+j)+1)*TW+:TW];
            quad_next[2*f*QUADS+q] = quad_next[2*f*QUADS+q] + {{2{tap_re[TW-1]}}, tap_re};
            quad_next[(2*f+1)*QUADS+q] = quad_next[(2*f+1)*QUADS+q] + {{2{tap_im[TW-1]}}, tap_im};
          end
        end
      end
    end
  end

  always @(posedge clk) begin : quad_loop
    integer q;
    if (tick) begin
      for (q = 0; q < PARTS * QUADS; q = q + 1) quad_reg[q] <= quad_next[q];
    end
  end

  // tap sums scaled to 1.0 = 64
  reg signed [SUM_W-1:0] sum_next[0:PARTS-1];
  reg signed [  A_W-1:0] gain_reg[0:PARTS-1];

  always @* begin : gain_sum_loop
    integer f;
    integer q;
    for (f = 0; f < PARTS; f = f + 1) begin
      sum_next[f] = 0;
      for (q = 0; q < QUADS; q = q + 1) begin
        sum_next[f] = sum_next[f] + {{2{quad_reg[f*QUADS+q][QUAD_W-1]}}, quad_reg[f*QUADS+q]};
      end
    end
  end

  always @(posedge clk) begin : gain_loop
    integer f;
    if (tick) begin
      for (f = 0; f < PARTS; f = f + 1) gain_reg[f] <= sum_next[f][SUM_W-1:4];
    end
  end

  // determinant products
  wire signed [A_W-1:0] xx_re = gain_reg[0];
  wire signed [A_W-1:0] xx_im = gain_reg[1];
  wire signed [A_W-1:0] xy_re = gain_reg[2];
  wire signed [A_W-1:0] xy_im = gain_reg[3];
  wire signed [A_W-1:0] yx_re = gain_reg[4];
  wire signed [A_W-1:0] yx_im = gain_reg[5];
  wire signed [A_W-1:0] yy_re = gain_reg[6];
  wire signed [A_W-1:0] yy_im = gain_reg[7];

  reg signed [PROD_W-1:0] prod_reg[0:7];

  always @(posedge clk) begin
    if (tick) begin
      prod_reg[0] <= xx_re * yy_re;
      prod_reg[1] <= xx_im * yy_im;
      prod_reg[2] <= xy_re * yx_re;
      prod_reg[3] <= xy_im * yx_im;
      prod_reg[4] <= xx_re * yy_im;
      prod_reg[5] <= xx_im * yy_re;
      prod_reg[6] <= xy_re * yx_im;
      prod_reg[7] <= xy_im * yx_re;
    end
  end

  // determinant
  reg signed [DET_W-1:0] prod_ext[0:7];
  reg signed [DET_W-1:0] det_re_reg;
  reg signed [DET_W-1:0] det_im_reg;

  always @* begin : extend_loop
    integer q;
    for (q = 0; q < 8; q = q + 1) prod_ext[q] = {{2{prod_reg[q][PROD_W-1]}}, prod_reg[q]};
  end

  always @(posedge clk) begin
    if (tick) begin
      det_re_reg <= prod_ext[0] - prod_ext[1] - prod_ext[2] + prod_ext[3];
      det_im_reg <= prod_ext[4] + prod_ext[5] - prod_ext[6] - prod_ext[7];
    end
  end

  // l1 magnitude as one sum, negation by inversion plus carry
  wire                sign_re = det_re_reg[DET_W-1];
  wire                sign_im = det_im_reg[DET_W-1];
  wire [METRIC_W-1:0] ones_re = {{(METRIC_W - DET_W) {1'b0}}, det_re_reg ^ {DET_W{sign_re}}};
  wire [METRIC_W-1:0] ones_im = {{(METRIC_W - DET_W) {1'b0}}, det_im_reg ^ {DET_W{sign_im}}};
  wire [METRIC_W-1:0] carry = {{(METRIC_W - 2) {1'b0}}, sign_re & sign_im, sign_re ^ sign_im};

  reg  [METRIC_W-1:0] metric_reg;

  always @(posedge clk) begin
    if (tick) metric_reg <= ones_re + ones_im + carry;
  end

  assign m_metric = metric_reg;

endmodule
