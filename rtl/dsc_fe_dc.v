`include "dsc_defs.vh"

module dsc_fe_dc #(
    parameter P = 160
) (
    input                         clk,
    input                         rst,
    input                         tick,
    input      [P*`DSC_ADC_W-1:0] s_data,
    input                         dc_en,
    input      [             3:0] shift_mean,
    input      [             3:0] shift_update,
    input                         update_valid,
    output reg [        P*11-1:0] m_y
);

  localparam ADC_W = `DSC_ADC_W;
  localparam Y_W = 11;

  // word sum, four levels of 4:1 grouping cover P up to 256
  localparam G1 = (P + 3) / 4;
  localparam G2 = (G1 + 3) / 4;
  localparam G3 = (G2 + 3) / 4;
  localparam S1_W = ADC_W + 2;
  localparam S2_W = ADC_W + 4;
  localparam S3_W = ADC_W + 6;
  localparam SUM_W = ADC_W + 8;

  // word mean as S * R / 2^K, R = round(2^K / P)
  localparam integer K = 10 + $clog2(P);
  localparam integer RECIP = (2 ** (K + 1) + P) / (2 * P);
  localparam signed [12:0] RECIP_S = RECIP[12:0];
  localparam MEAN_W = 16;
  localparam D_W = 32;
  localparam DQ_W = 11;

  integer                 g;
  integer                 j;

  // dc subtraction
  reg signed  [ DQ_W-1:0] dq_reg;
  reg         [P*Y_W-1:0] y_next;

  wire signed [ DQ_W-1:0] dq_used = dc_en ? dq_reg : {DQ_W{1'b0}};
  reg         [ADC_W-1:0] sample;

  always @* begin
    for (j = 0; j < P; j = j + 1) begin
      sample = s_data[j*ADC_W+:ADC_W];
      y_next[j*Y_W+:Y_W] = $signed({sample[ADC_W-1], sample, 2'b00}) - dq_used;
    end
  end

  always @(posedge clk) begin
    if (tick) m_y <= y_next;
  end

  // word sum tree
  wire       [4*G1*ADC_W-1:0] level0 = {{(4 * G1 - P) * ADC_W{1'b0}}, s_data};
  reg        [   G1*S1_W-1:0] sum1_next;
  reg        [   G1*S1_W-1:0] sum1_reg;
  reg        [   G2*S2_W-1:0] sum2_next;
  reg        [   G2*S2_W-1:0] sum2_reg;
  reg        [   G3*S3_W-1:0] sum3_next;
  reg        [   G3*S3_W-1:0] sum3_reg;
  reg signed [     SUM_W-1:0] sum4_next;
  reg signed [     SUM_W-1:0] sum4_reg;
  reg signed [     SUM_W-1:0] acc;
  reg        [     SUM_W-1:0] part;

  wire       [ 4*G2*S1_W-1:0] level1 = {{(4 * G2 - G1) * S1_W{1'b0}}, sum1_reg};
  wire       [ 4*G3*S2_W-1:0] level2 = {{(4 * G3 - G2) * S2_W{1'b0}}, sum2_reg};
  wire       [    4*S3_W-1:0] level3 = {{(4 - G3) * S3_W{1'b0}}, sum3_reg};

  always @* begin
    for (g = 0; g < G1; g = g + 1) begin
      acc = {SUM_W{1'b0}};
      for (j = 0; j < 4; j = j + 1) begin
        part = {{(SUM_W - ADC_W) {level0[(4*g+j)*ADC_W+ADC_W-1]}}, level0[(4*g+j)*ADC_W+:ADC_W]};
        acc  = acc + $signed(part);
      end
      sum1_next[g*S1_W+:S1_W] = acc[S1_W-1:0];
    end
    for (g = 0; g < G2; g = g + 1) begin
      acc = {SUM_W{1'b0}};
      for (j = 0; j < 4; j = j + 1) begin
        part = {{(SUM_W - S1_W) {level1[(4*g+j)*S1_W+S1_W-1]}}, level1[(4*g+j)*S1_W+:S1_W]};
        acc  = acc + $signed(part);
      end
      sum2_next[g*S2_W+:S2_W] = acc[S2_W-1:0];
    end
    for (g = 0; g < G3; g = g + 1) begin
      acc = {SUM_W{1'b0}};
      for (j = 0; j < 4; j = j + 1) begin
        part = {{(SUM_W - S2_W) {level2[(4*g+j)*S2_W+S2_W-1]}}, level2[(4*g+j)*S2_W+:S2_W]};
        acc  = acc + $signed(part);
      end
      sum3_next[g*S3_W+:S3_W] = acc[S3_W-1:0];
    end
    acc = {SUM_W{1'b0}};
    for (j = 0; j < 4; j = j + 1) begin
      part = {{(SUM_W - S3_W) {level3[j*S3_W+S3_W-1]}}, level3[j*S3_W+:S3_W]};
      acc  = acc + $signed(part);
    end
    sum4_next = acc;
  end

  always @(posedge clk) begin
    if (tick) begin
      sum1_reg <= sum1_next;
      sum2_reg <= sum2_next;
      sum3_reg <= sum3_next;
      sum4_reg <= sum4_next;
    end
  end

  // word mean in 2^-6 lsb, rounded half up; R is a constant, so the product is a few shifted adds
  wire signed [      31:0] mean_product = {{(32 - SUM_W) {sum4_reg[SUM_W-1]}}, sum4_reg} * RECIP_S;
  // rounding drops the low bits, and the top bits only repeat the sign
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [      31:0] mean_round = mean_product + (32'sd1 <<< (K - 7));
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed  [MEAN_W-1:0] mean_reg;

  always @(posedge clk) begin
    if (tick) mean_reg <= mean_round[K-6+:MEAN_W];
  end

  // running mean in 2^-21 lsb
  reg signed  [D_W-1:0] step_reg;
  reg signed  [D_W-1:0] estimate_reg;
  wire signed [D_W-1:0] mean_ext = {{(D_W - MEAN_W) {mean_reg[MEAN_W-1]}}, mean_reg};
  wire signed [D_W-1:0] step_next = mean_ext <<< (4'd15 - shift_mean);
  wire signed [D_W-1:0] estimate_next = estimate_reg + step_reg - (estimate_reg >>> shift_update);
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [D_W-1:0] estimate_round = estimate_reg + (32'sd1 <<< 18);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (tick) step_reg <= step_next;
  end

  always @(posedge clk) begin
    if (rst) begin
      estimate_reg <= {D_W{1'b0}};
      dq_reg       <= {DQ_W{1'b0}};
    end else if (tick) begin
      if (update_valid) estimate_reg <= estimate_next;
      dq_reg <= estimate_round[19+:DQ_W];
    end
  end

endmodule
