`include "dsc_defs.vh"

module dsc_cpr_bps_window #(
    parameter NG       = 20,
    parameter TRIALS   = 16,
    parameter HALF     = 6,
    parameter SHARED   = 0,
    parameter DIST_W   = 11,
    parameter GROUP_W  = 13,
    parameter WINDOW_W = 17
) (
    input                           clk,
    input                           rst,
    input                           tick,
    input                           s_valid,
    input  [NG*4*TRIALS*DIST_W-1:0] s_dist,
    // the coarse window has no winners
    /* verilator lint_off UNUSEDSIGNAL */
    input  [              NG*4-1:0] s_winner,
    /* verilator lint_on UNUSEDSIGNAL */
    output [              NG*4-1:0] m_center,
    output [NG*TRIALS*WINDOW_W-1:0] m_window
);

  localparam AHEAD = (HALF + NG - 1) / NG;
  localparam WORDS = 2 * AHEAD + 1;
  localparam TERMS = 2 * HALF + 1;

  // group metrics, newest word first in the line
  reg [GROUP_W-1:0] line_reg[0:WORDS-1][0:NG-1][0:TRIALS-1];
  reg [WORDS-1:0] line_valid_reg;
  integer p;
  integer m;
  integer t;

  always @(posedge clk) begin
    if (rst) line_valid_reg <= {WORDS{1'b0}};
    else if (tick) line_valid_reg <= {line_valid_reg[WORDS-2:0], s_valid};
  end

  wire [GROUP_W-1:0] distance[0:4*NG-1][0:TRIALS-1];

  genvar k;
  genvar i;
  genvar n;
  generate
    for (k = 0; k < 4 * NG; k = k + 1) begin : g_sym
      for (i = 0; i < TRIALS; i = i + 1) begin : g_trial
        assign distance[k][i] = {{(GROUP_W - DIST_W) {1'b0}}, s_dist[(k*TRIALS+i)*DIST_W+:DIST_W]};
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (tick) begin
      for (m = 0; m < NG; m = m + 1) begin
        for (t = 0; t < TRIALS; t = t + 1) begin
          line_reg[0][m][t] <= distance[4*m][t] + distance[4*m+1][t] + distance[4*m+2][t] + distance[4*m+3][t];
        end
      end
      for (p = 1; p < WORDS; p = p + 1) begin
        for (m = 0; m < NG; m = m + 1) begin
          for (t = 0; t < TRIALS; t = t + 1) line_reg[p][m][t] <= line_reg[p-1][m][t];
        end
      end
    end
  end

  // coarse winners beside the fine metrics
  generate
    if (SHARED) begin : g_winner
      reg [3:0] winner_reg[0:WORDS-1][0:NG-1];

      always @(posedge clk) begin
        if (tick) begin
          for (m = 0; m < NG; m = m + 1) begin
            winner_reg[0][m] <= s_winner[4*m+:4];
            for (p = 1; p < WORDS; p = p + 1) winner_reg[p][m] <= winner_reg[p-1][m];
          end
        end
      end
    end
  endgenerate

  // window of each group of the centre word, in two stages
  generate
    for (k = 0; k < NG; k = k + 1) begin : g_group
      localparam CENTER = AHEAD * NG + k;
      wire [TERMS-1:0] taken;

      for (n = 0; n < TERMS; n = n + 1) begin : g_taken
        localparam INDEX = CENTER - HALF + n;
        localparam WORD = WORDS - 1 - INDEX / NG;
        localparam GROUP = INDEX % NG;
        if (SHARED) begin : g_shared
          assign taken[n] = line_valid_reg[WORD] && g_winner.winner_reg[WORD][GROUP] == m_center[4*k+:4];
        end else begin : g_all
          assign taken[n] = line_valid_reg[WORD];
        end
      end

      if (SHARED) begin : g_center
        assign m_center[4*k+:4] = g_winner.winner_reg[WORDS-1-CENTER/NG][CENTER%NG];
      end else begin : g_no_center
        assign m_center[4*k+:4] = 4'd0;
      end

      for (i = 0; i < TRIALS; i = i + 1) begin : g_trial
        wire [WINDOW_W-1:0] term[0:TERMS-1];
        reg [WINDOW_W-1:0] early;
        reg [WINDOW_W-1:0] late;
        reg [WINDOW_W-1:0] early_reg;
        reg [WINDOW_W-1:0] late_reg;
        reg [WINDOW_W-1:0] sum_reg;
        integer e;

        for (n = 0; n < TERMS; n = n + 1) begin : g_term
          localparam INDEX = CENTER - HALF + n;
          assign term[n] = taken[n] ? {{(WINDOW_W - GROUP_W) {1'b0}}, line_reg[WORDS-1-INDEX/NG][INDEX%NG][i]} : {WINDOW_W{1'b0}};
        end

        // the centre group closes the early part
        always @* begin
          early = {WINDOW_W{1'b0}};
          late  = {WINDOW_W{1'b0}};
          for (e = 0; e <= HALF; e = e + 1) early = early + term[e];
          for (e = HALF + 1; e < TERMS; e = e + 1) late = late + term[e];
        end

        always @(posedge clk) begin
          if (tick) begin
            early_reg <= early;
            late_reg  <= late;
            sum_reg   <= early_reg + late_reg;
          end
        end

        assign m_window[(k*TRIALS+i)*WINDOW_W+:WINDOW_W] = sum_reg;
      end
    end
  endgenerate

endmodule
