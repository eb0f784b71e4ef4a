`include "dsc_defs.vh"

module dsc_fe_skew #(
    parameter P = 160
) (
    input                                            clk,
    input                                            rst,
    input                                            tick,
    input      [                           P*11-1:0] s_y,
    input                                            s_valid,
    input                                            hold_valid,
    input      [`DSC_SKEW_TAPS*`DSC_SKEW_COEF_W-1:0] taps,
    output reg [                           P*10-1:0] m_z
);

  localparam Y_W = 11;
  localparam NUM_TAPS = `DSC_SKEW_TAPS;
  localparam HALF = NUM_TAPS / 2;
  localparam COEF_W = `DSC_SKEW_COEF_W;
  localparam COEF_FRAC = COEF_W - 2;
  localparam PROD_W = Y_W + COEF_W;
  localparam SUM1_W = PROD_W + 1;
  localparam SUM2_W = PROD_W + 2;
  localparam SUM3_W = PROD_W + 3;
  localparam Z_W = 10;
  // y in quarter lsb, z in half lsb
  localparam SHIFT = COEF_FRAC + 1;
  localparam EXT = P + 2 * HALF;

  // the products and the rounding constant are summed in pairs over three
  // stages, which holds up to seven taps
  localparam PAIRS1 = (NUM_TAPS + 2) / 2;
  localparam PAIRS2 = 2;
  localparam signed [PROD_W-1:0] ROUND_HALF = 1 <<< (SHIFT - 1);

  integer                i;
  integer                k;

  // hold the word until the first samples of the next one are in
  reg     [   P*Y_W-1:0] hold_reg;
  reg     [HALF*Y_W-1:0] tail_reg;
  reg                    tail_valid_reg;

  always @(posedge clk) begin
    if (tick) begin
      hold_reg <= s_y;
      tail_reg <= hold_reg[(P-HALF)*Y_W+:HALF*Y_W];
    end
  end

  always @(posedge clk) begin
    if (rst) tail_valid_reg <= 1'b0;
    else if (tick) tail_valid_reg <= hold_valid;
  end

  // history and look-ahead count as zero when their word is not valid
  wire       [         HALF*Y_W-1:0] tail = tail_valid_reg ? tail_reg : {HALF * Y_W{1'b0}};
  wire       [         HALF*Y_W-1:0] head = s_valid ? s_y[0+:HALF*Y_W] : {HALF * Y_W{1'b0}};
  wire       [          EXT*Y_W-1:0] window = {head, hold_reg, tail};

  // products, tap k multiplies sample n - (k - HALF)
  reg        [P*NUM_TAPS*PROD_W-1:0] prod_next;
  reg        [P*NUM_TAPS*PROD_W-1:0] prod_reg;
  reg signed [              Y_W-1:0] sample;
  reg signed [           COEF_W-1:0] coef;
  reg signed [           PROD_W-1:0] prod;

  always @* begin
    for (i = 0; i < P; i = i + 1) begin
      for (k = 0; k < NUM_TAPS; k = k + 1) begin
        sample = window[(i+2*HALF-k)*Y_W+:Y_W];
        coef = taps[k*COEF_W+:COEF_W];
        prod = {{(PROD_W - Y_W) {sample[Y_W-1]}}, sample}
             * {{(PROD_W - COEF_W) {coef[COEF_W-1]}}, coef};
        prod_next[(i*NUM_TAPS+k)*PROD_W+:PROD_W] = prod;
      end
    end
  end

  always @(posedge clk) begin
    if (tick) prod_reg <= prod_next;
  end

  // addend m of the first level: product, rounding constant or nothing
  function signed [PROD_W-1:0] addend;
    input [NUM_TAPS*PROD_W-1:0] products;
    input integer m;
    begin
      if (m < NUM_TAPS) addend = products[m*PROD_W+:PROD_W];
      else if (m == NUM_TAPS) addend = ROUND_HALF;
      else addend = {PROD_W{1'b0}};
    end
  endfunction

  // adder tree
  reg        [P*PAIRS1*SUM1_W-1:0] sum1_next;
  reg        [P*PAIRS1*SUM1_W-1:0] sum1_reg;
  reg        [P*PAIRS2*SUM2_W-1:0] sum2_next;
  reg        [P*PAIRS2*SUM2_W-1:0] sum2_reg;
  reg        [          P*Z_W-1:0] z_next;
  reg signed [         PROD_W-1:0] left;
  reg signed [         PROD_W-1:0] right;
  reg signed [         SUM1_W-1:0] left1;
  reg signed [         SUM1_W-1:0] right1;
  reg signed [         SUM2_W-1:0] left2;
  reg signed [         SUM2_W-1:0] right2;
  reg signed [         SUM3_W-1:0] total;

  always @* begin
    for (i = 0; i < P; i = i + 1) begin
      for (k = 0; k < PAIRS1; k = k + 1) begin
        left = addend(prod_reg[i*NUM_TAPS*PROD_W+:NUM_TAPS*PROD_W], 2 * k);
        right = addend(prod_reg[i*NUM_TAPS*PROD_W+:NUM_TAPS*PROD_W], 2 * k + 1);
        sum1_next[(i*PAIRS1+k)*SUM1_W+:SUM1_W] = {left[PROD_W-1], left} + {right[PROD_W-1], right};
      end
    end
  end

  always @* begin
    for (i = 0; i < P; i = i + 1) begin
      for (k = 0; k < PAIRS2; k = k + 1) begin
        left1 = sum1_reg[(i*PAIRS1+2*k)*SUM1_W+:SUM1_W];
        right1 = (2 * k + 1 < PAIRS1) ? sum1_reg[(i*PAIRS1+2*k+1)*SUM1_W+:SUM1_W] : {SUM1_W{1'b0}};
        sum2_next[(i*PAIRS2+k)*SUM2_W+:SUM2_W] = {left1[SUM1_W-1], left1} + {right1[SUM1_W-1], right1};
      end
    end
  end

  // sum, round to half lsb and saturate
  always @* begin
    for (i = 0; i < P; i = i + 1) begin
      left2  = sum2_reg[(i*PAIRS2)*SUM2_W+:SUM2_W];
      right2 = sum2_reg[(i*PAIRS2+1)*SUM2_W+:SUM2_W];
      total  = {left2[SUM2_W-1], left2} + {right2[SUM2_W-1], right2};
      if (total[SUM3_W-1:SHIFT+Z_W-1] == {(SUM3_W - SHIFT - Z_W + 1) {total[SUM3_W-1]}})
        z_next[i*Z_W+:Z_W] = total[SHIFT+:Z_W];
      else z_next[i*Z_W+:Z_W] = {total[SUM3_W-1], {(Z_W - 1) {~total[SUM3_W-1]}}};
    end
  end

  always @(posedge clk) begin
    if (tick) begin
      sum1_reg <= sum1_next;
      sum2_reg <= sum2_next;
      m_z      <= z_next;
    end
  end

endmodule
