`include "dsc_defs.vh"

module dsc_fe_agc #(
    parameter P = 160
) (
    input                          clk,
    input                          rst,
    input                          tick,
    input      [2*P*`DSC_FE_W-1:0] s_data,
    input      [             15:0] target,
    input      [              3:0] shift,
    input                          agc_en,
    input      [             15:0] manual,
    input      [             15:0] cfg_manual,
    input                          update_valid,
    output reg [             15:0] m_power,
    output     [             15:0] m_gain
);

  localparam W = `DSC_FE_W;
  localparam SUBSET = 16;
  localparam STRIDE = P / SUBSET;
  localparam SQ_W = 2 * W - 1;
  localparam S1_W = SQ_W + 1;
  localparam S2_W = SQ_W + 2;
  localparam S3_W = SQ_W + 3;
  localparam S4_W = SQ_W + 4;
  localparam S5_W = SQ_W + 5;
  localparam ERR_W = 17;
  localparam STEP_W = ERR_W + 16;
  localparam ACC_W = 32;

  integer                        j;

  // squares of the subset
  reg        [2*SUBSET*SQ_W-1:0] square_next;
  reg        [2*SUBSET*SQ_W-1:0] square_reg;
  reg signed [            W-1:0] component;
  // a square is at most 2^18, so its top bit is never read
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [          2*W-1:0] square;
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin
    for (j = 0; j < 2 * SUBSET; j = j + 1) begin
      component = s_data[(2*(j/2)*STRIDE+(j%2))*W+:W];
      square = {{W{component[W-1]}}, component} * {{W{component[W-1]}}, component};
      square_next[j*SQ_W+:SQ_W] = square[SQ_W-1:0];
    end
  end

  // power tree, one level per stage
  reg  [16*S1_W-1:0] sum1_next;
  reg  [16*S1_W-1:0] sum1_reg;
  reg  [ 8*S2_W-1:0] sum2_next;
  reg  [ 8*S2_W-1:0] sum2_reg;
  reg  [ 4*S3_W-1:0] sum3_next;
  reg  [ 4*S3_W-1:0] sum3_reg;
  reg  [ 2*S4_W-1:0] sum4_next;
  reg  [ 2*S4_W-1:0] sum4_reg;
  // the division by 128 drops the low bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [   S5_W-1:0] total = {1'b0, sum4_reg[0+:S4_W]} + {1'b0, sum4_reg[S4_W+:S4_W]};
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin
    for (j = 0; j < 16; j = j + 1) begin
      sum1_next[j*S1_W+:S1_W] = {1'b0, square_reg[(2*j)*SQ_W+:SQ_W]}
                              + {1'b0, square_reg[(2*j+1)*SQ_W+:SQ_W]};
    end
    for (j = 0; j < 8; j = j + 1) begin
      sum2_next[j*S2_W+:S2_W] = {1'b0, sum1_reg[(2*j)*S1_W+:S1_W]}
                              + {1'b0, sum1_reg[(2*j+1)*S1_W+:S1_W]};
    end
    for (j = 0; j < 4; j = j + 1) begin
      sum3_next[j*S3_W+:S3_W] = {1'b0, sum2_reg[(2*j)*S2_W+:S2_W]}
                              + {1'b0, sum2_reg[(2*j+1)*S2_W+:S2_W]};
    end
    for (j = 0; j < 2; j = j + 1) begin
      sum4_next[j*S4_W+:S4_W] = {1'b0, sum3_reg[(2*j)*S3_W+:S3_W]}
                              + {1'b0, sum3_reg[(2*j+1)*S3_W+:S3_W]};
    end
  end

  // power in units of the target: sum / 128, saturated to 16 bits
  wire [15:0] power_next = (total[S5_W-1:7+16] != 0) ? 16'hFFFF : total[7+:16];

  always @(posedge clk) begin
    if (tick) begin
      square_reg <= square_next;
      sum1_reg   <= sum1_next;
      sum2_reg   <= sum2_next;
      sum3_reg   <= sum3_next;
      sum4_reg   <= sum4_next;
      m_power    <= power_next;
    end
  end

  // loop error scaled by 2^(16 - shift)
  wire signed [ ERR_W-1:0] error = {1'b0, target} - {1'b0, m_power};
  wire signed [STEP_W-1:0] error_ext = {{(STEP_W - ERR_W) {error[ERR_W-1]}}, error};
  reg signed  [STEP_W-1:0] step_reg;

  always @(posedge clk) begin
    if (tick) step_reg <= error_ext <<< (5'd16 - {1'b0, shift});
  end

  // loop register, 16 fractional bits below the gain lsb
  reg         [ACC_W-1:0] gain_reg;
  wire signed [ACC_W+1:0] step_ext = {{(ACC_W + 2 - STEP_W) {step_reg[STEP_W-1]}}, step_reg};
  wire signed [ACC_W+1:0] gain_sum = {2'b00, gain_reg} + step_ext;
  reg         [ACC_W-1:0] gain_next;

  always @* begin
    if (!agc_en) gain_next = {manual, 16'h0000};
    else if (gain_sum[ACC_W+1]) gain_next = {ACC_W{1'b0}};
    else if (gain_sum[ACC_W]) gain_next = {ACC_W{1'b1}};
    else gain_next = gain_sum[ACC_W-1:0];
  end

  always @(posedge clk) begin
    if (rst) gain_reg <= {cfg_manual, 16'h0000};
    else if (tick && update_valid) gain_reg <= gain_next;
  end

  assign m_gain = gain_reg[ACC_W-1:16];

endmodule
