`include "dsc_defs.vh"

module dsc_tone_centroid #(
    parameter N = 2048
) (
    input                              clk,
    input                              rst,
    input                              tick,
    input                              s_fwd_valid,
    input  [                      2:0] s_fwd_row,
    input  [2*(N/8)*(`DSC_FE_W+4)-1:0] s_fwd_x,
    input  [2*(N/8)*(`DSC_FE_W+4)-1:0] s_fwd_y,
    input                              s_valid,
    input                              s_window_first,
    input                              s_window_last,
    output                             m_delta_valid,
    output [                     11:0] m_delta,
    output [                     19:0] m_delta_freq,
    output [                 32*2-1:0] stat_tone
);

  localparam ROW = N / 8;
  localparam LOG2N = $clog2(N);
  localparam SPEC_W = `DSC_FE_W + 4;
  localparam LANE_W = 2 * SPEC_W;
  localparam LANES = ROW / 4;
  localparam LANE_SEL_W = $clog2(ROW);
  localparam E_W = 10;
  localparam SQ_W = 19;
  localparam POWER_W = 15;
  localparam WEIGHT_W = $clog2(LANES);
  localparam WEIGHTED_W = POWER_W + WEIGHT_W + 1;
  localparam R0_W = POWER_W + WEIGHT_W;
  localparam R1_W = WEIGHTED_W + WEIGHT_W;
  localparam S0_W = 32;
  localparam T_W = 44;
  localparam U_W = R0_W + 3;
  localparam FLOOR_W = U_W - LOG2N - 1;
  localparam QUOTIENT = LOG2N;
  localparam REM_W = T_W + 3;
  localparam COUNT_W = $clog2(QUOTIENT + 1);
  localparam [31:0] DELTA_MAX_WORD = N / 8 - 1;
  localparam [31:0] COUNT_START_WORD = QUOTIENT;
  localparam [QUOTIENT-1:0] DELTA_MAX = DELTA_MAX_WORD[QUOTIENT-1:0];
  localparam [COUNT_W-1:0] COUNT_START = COUNT_START_WORD[COUNT_W-1:0];

  // subset lanes 4 j + s, rounded to 10 bits
  function [E_W-1:0] round10;
    input [SPEC_W-1:0] value;
    reg signed [SPEC_W:0] biased;
    reg signed [SPEC_W:0] shifted;
    begin
      biased  = $signed({value[SPEC_W-1], value}) + 8 - {{SPEC_W{1'b0}}, value[SPEC_W-1]};
      shifted = biased >>> 4;
      if (shifted > 511) round10 = 10'h1FF;
      else round10 = shifted[E_W-1:0];
    end
  endfunction

  // block count of the forward rows, for the lane subset
  reg [1:0] block_reg;

  always @(posedge clk) begin
    if (rst) block_reg <= 2'd0;
    else if (tick && s_fwd_valid && s_fwd_row == 3'd7) block_reg <= block_reg + 2'd1;
  end

  reg [LANES*4*E_W-1:0] sample_reg;

  genvar j;
  generate
    for (j = 0; j < LANES; j = j + 1) begin : g_sample
      localparam [31:0] GROUP_WORD = j;
      wire [LANE_SEL_W-1:0] lane = {GROUP_WORD[LANE_SEL_W-3:0], block_reg};
      wire [    LANE_W-1:0] x = s_fwd_x[lane*LANE_W+:LANE_W];
      wire [    LANE_W-1:0] y = s_fwd_y[lane*LANE_W+:LANE_W];

      always @(posedge clk) begin
        if (tick) begin
          sample_reg[(4*j+0)*E_W+:E_W] <= round10(x[0+:SPEC_W]);
          sample_reg[(4*j+1)*E_W+:E_W] <= round10(x[SPEC_W+:SPEC_W]);
          sample_reg[(4*j+2)*E_W+:E_W] <= round10(y[0+:SPEC_W]);
          sample_reg[(4*j+3)*E_W+:E_W] <= round10(y[SPEC_W+:SPEC_W]);
        end
      end
    end
  endgenerate

  // The forward row is taken two ticks ahead of the multiplied row of the
  // same bins, whose valid and window flags enter the lines below. The row
  // weight k1 + 8 s follows the forward row, so it always matches its lanes.
  reg [7:0] valid_line;
  reg [6:0] first_line;
  reg [7:0] last_line;
  reg [5*8-1:0] weight_line;

  always @(posedge clk) begin
    if (rst) valid_line <= 8'd0;
    else if (tick) valid_line <= {valid_line[6:0], s_valid};
  end

  always @(posedge clk) begin
    if (tick) begin
      first_line  <= {first_line[5:0], s_window_first};
      last_line   <= {last_line[6:0], s_window_last};
      weight_line <= {weight_line[5*7-1:0], block_reg, s_fwd_row};
    end
  end

  wire [4:0] weight = weight_line[5*7+:5];

  // squares
  reg [LANES*4*SQ_W-1:0] square_reg;

  genvar c;
  generate
    for (c = 0; c < 4 * LANES; c = c + 1) begin : g_square
      wire signed [ E_W-1:0] value = sample_reg[c*E_W+:E_W];
      wire signed [SQ_W-1:0] square = value * value;

      always @(posedge clk) begin
        if (tick) square_reg[c*SQ_W+:SQ_W] <= square;
      end
    end
  endgenerate

  // the floor of the row's block, chosen a tick ahead
  reg [FLOOR_W-1:0] floor_even_reg;
  reg [FLOOR_W-1:0] floor_odd_reg;
  reg [FLOOR_W-1:0] floor_reg;

  always @(posedge clk) begin
    if (tick) floor_reg <= weight_line[3] ? floor_odd_reg : floor_even_reg;
  end

  // lane power P' and the power P'' above the floor
  reg [LANES*(POWER_W+1)-1:0] level_reg;
  reg [LANES*(POWER_W+1)-1:0] power_reg;

  generate
    for (j = 0; j < LANES; j = j + 1) begin : g_power
      // the six bits below P' are dropped
      /* verilator lint_off UNUSEDSIGNAL */
      wire [SQ_W+1:0] sum = ({2'b00, square_reg[(4*j)*SQ_W+:SQ_W]} + {2'b00, square_reg[(4*j+1)*SQ_W+:SQ_W]})
          + ({2'b00, square_reg[(4*j+2)*SQ_W+:SQ_W]} + {2'b00, square_reg[(4*j+3)*SQ_W+:SQ_W]});
      /* verilator lint_on UNUSEDSIGNAL */
      wire [POWER_W-1:0] level = sum[SQ_W+1:6];
      wire [POWER_W:0] excess = {1'b0, level} - {{(POWER_W + 1 - FLOOR_W) {1'b0}}, floor_reg};

      always @(posedge clk) begin
        if (tick) begin
          level_reg[j*(POWER_W+1)+:POWER_W+1] <= {1'b0, level};
          power_reg[j*(POWER_W+1)+:POWER_W+1] <= excess[POWER_W] ? {(POWER_W + 1) {1'b0}} : excess;
        end
      end
    end
  endgenerate

  // lane sums of P'' and of m_j P'', delayed to meet the window flags of the spectrum rows
  wire [R0_W-1:0] power_row;
  wire [R0_W-1:0] level_row;
  wire [R1_W-1:0] weighted_row;
  wire [LANES*WEIGHTED_W-1:0] weighted;

  generate
    for (j = 0; j < LANES; j = j + 1) begin : g_weighted
      localparam integer M = (j < LANES / 2) ? j : j - LANES;
      localparam [31:0] M_WORD = M;
      localparam signed [WEIGHT_W:0] WEIGHT = M_WORD[WEIGHT_W:0];
      wire signed [POWER_W:0] power = power_reg[j*(POWER_W+1)+:POWER_W+1];
      wire signed [WEIGHTED_W-1:0] product = power * WEIGHT;

      assign weighted[j*WEIGHTED_W+:WEIGHTED_W] = product;
    end
  endgenerate

  dsc_tone_tree #(
      .COUNT (LANES),
      .IN_W  (POWER_W + 1),
      .OUT_W (R0_W),
      .LEVELS(5)
  ) u_power_row (
      .clk   (clk),
      .tick  (tick),
      .s_data(power_reg),
      .m_sum (power_row)
  );

  dsc_tone_tree #(
      .COUNT (LANES),
      .IN_W  (POWER_W + 1),
      .OUT_W (R0_W),
      .LEVELS(5)
  ) u_level_row (
      .clk   (clk),
      .tick  (tick),
      .s_data(level_reg),
      .m_sum (level_row)
  );

  dsc_tone_tree #(
      .COUNT (LANES),
      .IN_W  (WEIGHTED_W),
      .OUT_W (R1_W),
      .LEVELS(6)
  ) u_weighted_row (
      .clk   (clk),
      .tick  (tick),
      .s_data(weighted),
      .m_sum (weighted_row)
  );

  // block sums of P', closed by row 7 into the floor of the block's parity
  reg [U_W-1:0] block_level_reg;
  wire [U_W-1:0] block_level = (weight[2:0] == 3'd0 ? {U_W{1'b0}} : block_level_reg) + {3'b000, level_row};

  always @(posedge clk) begin
    if (tick & valid_line[5]) block_level_reg <= block_level;
  end

  always @(posedge clk) begin
    if (rst) begin
      floor_even_reg <= {FLOOR_W{1'b0}};
      floor_odd_reg  <= {FLOOR_W{1'b0}};
    end else if (tick & valid_line[5] & (weight[2:0] == 3'd7)) begin
      if (weight[3]) floor_odd_reg <= block_level[U_W-1-:FLOOR_W];
      else floor_even_reg <= block_level[U_W-1-:FLOOR_W];
    end
  end

  // row product and window sums
  reg [R0_W-1:0] power_row_reg;
  reg [R0_W+4:0] weighted_power_reg;
  reg [S0_W-1:0] window_power_reg;
  reg signed [T_W-1:0] window_moment_reg;

  always @(posedge clk) begin
    if (tick) begin
      power_row_reg <= power_row;
      weighted_power_reg <= power_row * weight;
    end
  end

  wire signed [T_W-1:0] row_moment = $signed(
      {{(T_W - R0_W - 5) {1'b0}}, weighted_power_reg}
  ) + ($signed(
      {{(T_W - R1_W) {weighted_row[R1_W-1]}}, weighted_row}
  ) <<< 5);

  always @(posedge clk) begin
    if (tick & valid_line[6]) begin
      if (first_line[6]) begin
        window_power_reg  <= {{(S0_W - R0_W) {1'b0}}, power_row_reg};
        window_moment_reg <= row_moment;
      end else begin
        window_power_reg  <= window_power_reg + {{(S0_W - R0_W) {1'b0}}, power_row_reg};
        window_moment_reg <= window_moment_reg + row_moment;
      end
    end
  end

  // rounded quotient T / S0, one bit per tick
  wire window_done = valid_line[7] & last_line[7];

  reg abs_valid_reg;
  reg [T_W-1:0] abs_moment_reg;
  reg abs_negative_reg;
  reg [S0_W-1:0] abs_power_reg;

  always @(posedge clk) begin
    if (rst) abs_valid_reg <= 1'b0;
    else if (tick) abs_valid_reg <= window_done;
  end

  always @(posedge clk) begin
    if (tick & window_done) begin
      abs_moment_reg <= window_moment_reg[T_W-1] ? -window_moment_reg : window_moment_reg;
      abs_negative_reg <= window_moment_reg[T_W-1];
      abs_power_reg <= window_power_reg;
    end
  end

  reg [REM_W-1:0] remainder_reg;
  reg [REM_W-1:0] divisor_reg;
  reg [QUOTIENT-1:0] quotient_reg;
  reg [COUNT_W-1:0] count_reg;
  reg finish_reg;
  reg negative_reg;
  reg zero_reg;
  reg [S0_W-1:0] divide_power_reg;

  wire [REM_W:0] difference = {1'b0, remainder_reg} - {1'b0, divisor_reg};

  always @(posedge clk) begin
    if (rst) begin
      count_reg  <= {COUNT_W{1'b0}};
      finish_reg <= 1'b0;
    end else if (tick) begin
      if (abs_valid_reg) begin
        count_reg <= COUNT_START;
      end else if (count_reg != 0) begin
        count_reg <= count_reg - 1'b1;
      end
      finish_reg <= (count_reg == 1);
    end
  end

  always @(posedge clk) begin
    if (tick) begin
      if (abs_valid_reg) begin
        remainder_reg <= {2'b00, abs_moment_reg, 1'b0} + {{(REM_W - S0_W) {1'b0}}, abs_power_reg};
        divisor_reg <= {{(REM_W - S0_W - 1) {1'b0}}, abs_power_reg, 1'b0} << (QUOTIENT - 1);
        negative_reg <= abs_negative_reg;
        zero_reg <= abs_power_reg == 0;
        divide_power_reg <= abs_power_reg;
      end else if (count_reg != 0) begin
        if (!difference[REM_W]) remainder_reg <= difference[REM_W-1:0];
        divisor_reg  <= divisor_reg >> 1;
        quotient_reg <= {quotient_reg[QUOTIENT-2:0], ~difference[REM_W]};
      end
    end
  end

  // limit, sign and status
  wire [QUOTIENT-1:0] magnitude = (quotient_reg > DELTA_MAX) ? DELTA_MAX : quotient_reg;
  wire [11:0] magnitude_wide = {{(12 - QUOTIENT) {1'b0}}, magnitude};
  wire [11:0] delta_next = zero_reg ? 12'd0 : negative_reg ? -magnitude_wide : magnitude_wide;

  reg delta_valid_reg;
  reg delta_seen_reg;
  reg [11:0] delta_reg;
  reg [S0_W-1:0] power_status_reg;

  always @(posedge clk) begin
    if (rst) begin
      delta_valid_reg  <= 1'b0;
      delta_seen_reg   <= 1'b0;
      delta_reg        <= 12'd0;
      power_status_reg <= {S0_W{1'b0}};
    end else if (tick) begin
      delta_valid_reg <= finish_reg;
      if (finish_reg) begin
        delta_seen_reg   <= 1'b1;
        delta_reg        <= delta_next;
        power_status_reg <= divide_power_reg;
      end
    end
  end

  assign m_delta_valid = delta_valid_reg;
  assign m_delta = delta_reg;
  assign m_delta_freq = {{8{delta_reg[11]}}, delta_reg} << (21 - LOG2N);
  assign stat_tone = {power_status_reg, delta_seen_reg, 19'd0, delta_reg};

endmodule
