`include "dsc_defs.vh"

module dsc_cpr_unwrap #(
    parameter NG = 20
) (
    input              clk,
    input              rst,
    input              tick,
    input              s_valid,
    input  [NG*10-1:0] s_theta,
    output [NG*14-1:0] m_phase
);

  // valid of the word at the jumps and the three prefix stages
  reg [4:1] valid_reg;

  always @(posedge clk) begin
    if (rst) valid_reg <= 4'd0;
    else if (tick) valid_reg <= {valid_reg[3:1], s_valid};
  end

  // jumps, with the last estimate of the previous valid word
  reg         [9:0] last_theta_reg;
  reg               last_seen_reg;
  wire signed [9:0] theta          [0:NG-1];
  wire signed [9:0] previous       [0:NG-1];
  wire        [3:0] jump           [0:NG-1];

  genvar m;
  generate
    for (m = 0; m < NG; m = m + 1) begin : g_jump
      assign theta[m] = s_theta[m*10+:10];
      if (m == 0) begin : g_first
        assign previous[m] = last_theta_reg;
      end else begin : g_inner
        assign previous[m] = s_theta[(m-1)*10+:10];
      end
      wire signed [10:0] delta = theta[m] - previous[m];
      wire skip = m == 0 && !last_seen_reg;
      assign jump[m] = skip ? 4'd0 : delta >= 11'sd512 ? 4'hF : delta < -11'sd512 ? 4'd1 : 4'd0;
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) last_seen_reg <= 1'b0;
    else if (tick && s_valid) last_seen_reg <= 1'b1;
  end

  always @(posedge clk) begin
    if (tick && s_valid) last_theta_reg <= s_theta[(NG-1)*10+:10];
  end

  // prefix sums modulo 16, two levels per stage
  reg [3:0] sum_reg[0:3][0:NG-1];
  reg [9:0] theta_reg[0:3][0:NG-1];
  integer i;
  integer s;

  genvar stage;
  generate
    for (stage = 0; stage < 3; stage = stage + 1) begin : g_prefix
      localparam NEAR = 1 << (2 * stage);
      localparam FAR = 2 * NEAR;
      wire [3:0] half[0:NG-1];
      wire [3:0] full[0:NG-1];
      for (m = 0; m < NG; m = m + 1) begin : g_pos
        if (m >= NEAR) begin : g_near
          assign half[m] = sum_reg[stage][m] + sum_reg[stage][m-NEAR];
        end else begin : g_near_copy
          assign half[m] = sum_reg[stage][m];
        end
        if (m >= FAR) begin : g_far
          assign full[m] = half[m] + half[m-FAR];
        end else begin : g_far_copy
          assign full[m] = half[m];
        end

        always @(posedge clk) begin
          if (tick) sum_reg[stage+1][m] <= full[m];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (tick) begin
      for (i = 0; i < NG; i = i + 1) begin
        sum_reg[0][i]   <= jump[i];
        theta_reg[0][i] <= s_theta[i*10+:10];
        for (s = 1; s < 4; s = s + 1) theta_reg[s][i] <= theta_reg[s-1][i];
      end
    end
  end

  // quadrant and unwrapped phase
  reg [3:0] quadrant_reg;
  reg [13:0] phase_reg[0:NG-1];
  wire [3:0] quadrant_last = quadrant_reg + sum_reg[3][NG-1];

  always @(posedge clk) begin
    if (rst) quadrant_reg <= 4'd0;
    else if (tick && valid_reg[4]) quadrant_reg <= quadrant_last;
  end

  always @(posedge clk) begin
    if (tick) begin
      for (i = 0; i < NG; i = i + 1)
      phase_reg[i] <= {quadrant_reg + sum_reg[3][i], 10'd0} + {{4{theta_reg[3][i][9]}}, theta_reg[3][i]};
    end
  end

  generate
    for (m = 0; m < NG; m = m + 1) begin : g_out
      assign m_phase[m*14+:14] = phase_reg[m];
    end
  endgenerate

endmodule
