`include "dsc_defs.vh"

module dsc_cpr_gain #(
    parameter SYMS = 80
) (
    input                         clk,
    input                         rst,
    input                         tick,
    input                         s_valid,
    input                         s_active,
    input  [                 8:0] s_level,
    input  [                 3:0] s_shift,
    input  [SYMS*2*`DSC_EQ_W-1:0] s_z,
    output [SYMS*2*`DSC_EQ_W-1:0] m_z
);

  localparam EW = `DSC_EQ_W;
  localparam NG = SYMS / 4;
  localparam PARTS = (NG + 3) / 4;
  localparam GAIN_W = 12;
  localparam ACC_W = 24;
  localparam PROD_W = EW + GAIN_W + 1;
  localparam SQUARE_W = 2 * EW + 1;
  localparam PART_W = SQUARE_W + 2;
  localparam POWER_W = 24;
  localparam TARGET_W = 26;
  localparam ERROR_W = 27;
  localparam SUM_W = 28;
  localparam [ACC_W-1:0] ACC_RESET = 24'h40_0000;
  localparam integer FACTOR = 10 * NG;
  localparam [7:0] TARGET_FACTOR = FACTOR[7:0];

  reg [ACC_W-1:0] acc_reg;
  wire [GAIN_W-1:0] gain = acc_reg[ACC_W-1:ACC_W-GAIN_W];
  wire signed [GAIN_W:0] factor = {1'b0, gain};

  // scaling of every symbol
  function signed [EW-1:0] scale;
    input signed [EW-1:0] value;
    input signed [GAIN_W:0] by;
    // the low ten bits are rounded away
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [ PROD_W-1:0] product;
    /* verilator lint_on UNUSEDSIGNAL */
    reg signed [PROD_W-11:0] rounded;
    begin
      product = value * by + 512;
      rounded = product[PROD_W-1:10];
      if (rounded > 511) scale = 10'sd511;
      else if (rounded < -511) scale = -10'sd511;
      else scale = rounded[EW-1:0];
    end
  endfunction

  genvar k;
  generate
    for (k = 0; k < 2 * SYMS; k = k + 1) begin : g_part
      assign m_z[k*EW+:EW] = s_active ? scale(s_z[k*EW+:EW], factor) : s_z[k*EW+:EW];
    end
  endgenerate

  // measured symbols, the first of every group
  reg signed [EW-1:0] sample_re_reg[0:NG-1];
  reg signed [EW-1:0] sample_im_reg[0:NG-1];
  reg [SQUARE_W-1:0] square_reg[0:4*PARTS-1];
  reg [PART_W-1:0] part_reg[0:PARTS-1];
  reg [POWER_W-1:0] power_reg;
  reg [8:0] level_reg;
  reg [17:0] level_square_reg;
  reg [TARGET_W-1:0] target_reg[2:3];
  reg [3:0] shift_reg[0:4];
  reg [4:0] update_reg;
  reg signed [ERROR_W-1:0] error_reg;
  integer m;
  integer s;

  always @(posedge clk) begin
    if (rst) update_reg <= 5'd0;
    else if (tick) update_reg <= {update_reg[3:0], s_valid && s_active && s_shift != 4'd0};
  end

  // squares, sums of four, total and error
  reg [POWER_W-1:0] power_sum;

  always @(*) begin
    power_sum = {POWER_W{1'b0}};
    for (m = 0; m < PARTS; m = m + 1)
    power_sum = power_sum + {{(POWER_W - PART_W) {1'b0}}, part_reg[m]};
  end

  always @(posedge clk) begin
    if (tick) begin
      for (m = 0; m < NG; m = m + 1) begin
        sample_re_reg[m] <= m_z[8*m*EW+:EW];
        sample_im_reg[m] <= m_z[(8*m+1)*EW+:EW];
        square_reg[m] <= sample_re_reg[m] * sample_re_reg[m] + sample_im_reg[m] * sample_im_reg[m];
      end
      for (m = NG; m < 4 * PARTS; m = m + 1) square_reg[m] <= {SQUARE_W{1'b0}};
      for (m = 0; m < PARTS; m = m + 1) begin
        part_reg[m] <= {2'b00, square_reg[4*m]} + {2'b00, square_reg[4*m+1]}
            + {2'b00, square_reg[4*m+2]} + {2'b00, square_reg[4*m+3]};
      end
      power_reg <= power_sum;
      error_reg <= $signed({1'b0, target_reg[3]}) - $signed({3'b000, power_reg});

      level_reg <= s_level;
      level_square_reg <= level_reg * level_reg;
      target_reg[2] <= level_square_reg * TARGET_FACTOR;
      target_reg[3] <= target_reg[2];

      shift_reg[0] <= s_shift;
      for (s = 1; s < 5; s = s + 1) shift_reg[s] <= shift_reg[s-1];
    end
  end

  // accumulator, clamped to its range
  wire signed [SUM_W-1:0] step = $signed({error_reg[ERROR_W-1], error_reg}) >>> shift_reg[4];
  wire signed [SUM_W-1:0] next = $signed({4'b0000, acc_reg}) + step;

  always @(posedge clk) begin
    if (rst) acc_reg <= ACC_RESET;
    else if (tick && update_reg[4]) begin
      if (next < 0) acc_reg <= {ACC_W{1'b0}};
      else if (next[SUM_W-1:ACC_W] != 4'd0) acc_reg <= {ACC_W{1'b1}};
      else acc_reg <= next[ACC_W-1:0];
    end
  end

endmodule
