`include "dsc_defs.vh"

module dsc_cpr_vv #(
    parameter SYMS = 80
) (
    input                         clk,
    input                         rst,
    input                         tick,
    input                         s_valid,
    input  [SYMS*2*`DSC_EQ_W-1:0] s_z,
    output [       SYMS/4*10-1:0] m_theta
);

  localparam EW = `DSC_EQ_W;
  localparam NG = SYMS / 4;
  localparam HALF = 3;
  localparam AHEAD = (HALF + NG - 1) / NG;
  localparam WORDS = 2 * AHEAD + 1;
  localparam G_W = 18;
  localparam S_W = 21;

  function signed [11:0] clamp_s;
    input signed [14:0] value;
    begin
      if (value > 15'sd2047) clamp_s = 12'sd2047;
      else if (value < -15'sd2047) clamp_s = -12'sd2047;
      else clamp_s = value[11:0];
    end
  endfunction

  // valid of the word at the squares, clamp, fourth power and fourth power sum
  reg [4:1] valid_reg;

  always @(posedge clk) begin
    if (rst) valid_reg <= 4'd0;
    else if (tick) valid_reg <= {valid_reg[3:1], s_valid};
  end

  // fourth power per symbol
  wire signed [G_W-1:0] u_re[0:SYMS-1];
  wire signed [G_W-1:0] u_im[0:SYMS-1];

  genvar k;
  generate
    for (k = 0; k < SYMS; k = k + 1) begin : g_sym
      wire signed [EW-1:0] z_re = s_z[2*k*EW+:EW];
      wire signed [EW-1:0] z_im = s_z[(2*k+1)*EW+:EW];
      reg signed [2*EW+1:0] rr_reg;
      reg signed [2*EW+1:0] ii_reg;
      reg signed [2*EW+1:0] ri_reg;
      reg signed [11:0] s_re_reg;
      reg signed [11:0] s_im_reg;
      reg signed [25:0] ss_rr_reg;
      reg signed [25:0] ss_ii_reg;
      reg signed [25:0] ss_ri_reg;
      reg signed [15:0] u_re_reg;
      reg signed [15:0] u_im_reg;

      // the low bits are rounded away
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [2*EW+1:0] sq_re = rr_reg - ii_reg + 64;
      wire signed [2*EW+1:0] sq_im = 2 * ri_reg + 64;
      wire signed [25:0] four_re = ss_rr_reg - ss_ii_reg + 128;
      wire signed [25:0] four_im = 2 * ss_ri_reg + 128;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        if (tick) begin
          rr_reg <= z_re * z_re;
          ii_reg <= z_im * z_im;
          ri_reg <= z_re * z_im;
          s_re_reg <= clamp_s(sq_re[2*EW+1:7]);
          s_im_reg <= clamp_s(sq_im[2*EW+1:7]);
          ss_rr_reg <= s_re_reg * s_re_reg;
          ss_ii_reg <= s_im_reg * s_im_reg;
          ss_ri_reg <= s_re_reg * s_im_reg;
          u_re_reg <= four_re[23:8];
          u_im_reg <= four_im[23:8];
        end
      end

      assign u_re[k] = {{(G_W - 16) {u_re_reg[15]}}, u_re_reg};
      assign u_im[k] = {{(G_W - 16) {u_im_reg[15]}}, u_im_reg};
    end
  endgenerate

  // group sums, newest word first in the line
  reg signed [G_W-1:0] line_re_reg[0:WORDS-1][0:NG-1];
  reg signed [G_W-1:0] line_im_reg[0:WORDS-1][0:NG-1];
  reg [WORDS-1:0] line_valid_reg;
  integer p;
  integer m;

  always @(posedge clk) begin
    if (rst) line_valid_reg <= {WORDS{1'b0}};
    else if (tick) line_valid_reg <= {line_valid_reg[WORDS-2:0], valid_reg[4]};
  end

  always @(posedge clk) begin
    if (tick) begin
      for (m = 0; m < NG; m = m + 1) begin
        line_re_reg[0][m] <= u_re[4*m] + u_re[4*m+1] + u_re[4*m+2] + u_re[4*m+3];
        line_im_reg[0][m] <= u_im[4*m] + u_im[4*m+1] + u_im[4*m+2] + u_im[4*m+3];
      end
      for (p = 1; p < WORDS; p = p + 1) begin
        for (m = 0; m < NG; m = m + 1) begin
          line_re_reg[p][m] <= line_re_reg[p-1][m];
          line_im_reg[p][m] <= line_im_reg[p-1][m];
        end
      end
    end
  end

  // window of seven groups around each group of the middle word
  generate
    for (k = 0; k < NG; k = k + 1) begin : g_group
      localparam CENTER = AHEAD * NG + k;
      wire signed [S_W-1:0] term_re[0:2*HALF];
      wire signed [S_W-1:0] term_im[0:2*HALF];
      genvar i;
      for (i = 0; i <= 2 * HALF; i = i + 1) begin : g_term
        localparam INDEX = CENTER - HALF + i;
        localparam WORD = WORDS - 1 - INDEX / NG;
        localparam GROUP = INDEX % NG;
        wire signed [G_W-1:0] group_re = line_re_reg[WORD][GROUP];
        wire signed [G_W-1:0] group_im = line_im_reg[WORD][GROUP];
        assign term_re[i] = line_valid_reg[WORD] ? {{(S_W - G_W) {group_re[G_W-1]}}, group_re} : {S_W{1'b0}};
        assign term_im[i] = line_valid_reg[WORD] ? {{(S_W - G_W) {group_im[G_W-1]}}, group_im} : {S_W{1'b0}};
      end

      reg signed [S_W-1:0] early_re_reg;
      reg signed [S_W-1:0] early_im_reg;
      reg signed [S_W-1:0] late_re_reg;
      reg signed [S_W-1:0] late_im_reg;
      reg signed [S_W-1:0] sum_re_reg;
      reg signed [S_W-1:0] sum_im_reg;
      reg [9:0] theta_reg;
      wire [9:0] angle;

      always @(posedge clk) begin
        if (tick) begin
          early_re_reg <= term_re[0] + term_re[1] + term_re[2] + term_re[3];
          early_im_reg <= term_im[0] + term_im[1] + term_im[2] + term_im[3];
          late_re_reg <= term_re[4] + term_re[5] + term_re[6];
          late_im_reg <= term_im[4] + term_im[5] + term_im[6];

          // a qpsk point raised to the fourth lies at half a turn
          sum_re_reg <= -early_re_reg - late_re_reg;
          sum_im_reg <= -early_im_reg - late_im_reg;

          theta_reg <= angle;
        end
      end

      dsc_cpr_atan #(
          .IN_W(S_W),
          .W   (12),
          .ITER(10),
          .Z   (14)
      ) u_atan (
          .clk    (clk),
          .tick   (tick),
          .s_re   (sum_re_reg),
          .s_im   (sum_im_reg),
          .m_angle(angle)
      );

      assign m_theta[k*10+:10] = theta_reg;
    end
  endgenerate

endmodule
