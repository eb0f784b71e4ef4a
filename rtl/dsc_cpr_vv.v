`include "dsc_defs.vh"

module dsc_cpr_vv #(
    parameter SYMS = 80
) (
    input                         clk,
    input                         rst,
    input                         tick,
    input                         s_valid,
    input  [SYMS*2*`DSC_EQ_W-1:0] s_z,
    input  [                 1:0] s_window,
    output [       SYMS/4*10-1:0] m_theta
);

  localparam EW = `DSC_EQ_W;
  localparam NG = SYMS / 4;
  localparam HALF_SHORT = 3;
  localparam HALF_MEDIUM = 7;
  localparam HALF_LONG = 14;
  localparam AHEAD = (HALF_LONG + NG - 1) / NG;
  localparam EXTRA = AHEAD * NG > HALF_LONG ? 0 : 1;
  localparam WORDS = 2 * AHEAD + 1 + EXTRA;
  localparam LEVELS = $clog2(NG);
  localparam EARLY = LEVELS < 3 ? LEVELS : 3;
  localparam G_W = 18;
  localparam PART_W = G_W + EARLY;
  localparam S_W = 23;
  localparam CODE_DEPTH = 6 + AHEAD;

  function signed [11:0] clamp_s;
    input signed [14:0] value;
    begin
      if (value > 15'sd2047) clamp_s = 12'sd2047;
      else if (value < -15'sd2047) clamp_s = -12'sd2047;
      else clamp_s = value[11:0];
    end
  endfunction

  // valid of the word at the squares, clamp, fourth power, group sums and prefix
  reg [6:1] valid_reg;

  always @(posedge clk) begin
    if (rst) valid_reg <= 6'd0;
    else if (tick) valid_reg <= {valid_reg[5:1], s_valid};
  end

  // window code of the word, used when its groups are the window centres
  reg [1:0] code_reg[1:CODE_DEPTH];
  integer c;

  always @(posedge clk) begin
    if (tick) begin
      code_reg[1] <= s_window;
      for (c = 2; c <= CODE_DEPTH; c = c + 1) code_reg[c] <= code_reg[c-1];
    end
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

  // group sums
  reg signed [G_W-1:0] group_re_reg[0:NG-1];
  reg signed [G_W-1:0] group_im_reg[0:NG-1];
  integer m;

  always @(posedge clk) begin
    if (tick) begin
      for (m = 0; m < NG; m = m + 1) begin
        group_re_reg[m] <= u_re[4*m] + u_re[4*m+1] + u_re[4*m+2] + u_re[4*m+3];
        group_im_reg[m] <= u_im[4*m] + u_im[4*m+1] + u_im[4*m+2] + u_im[4*m+3];
      end
    end
  end

  // prefix within blocks of eight groups
  reg signed [PART_W-1:0] part_re_reg[0:NG-1];
  reg signed [PART_W-1:0] part_im_reg[0:NG-1];

  genvar l;
  genvar g;
  generate
    for (l = 0; l <= EARLY; l = l + 1) begin : g_early
      wire signed [PART_W-1:0] re[0:NG-1];
      wire signed [PART_W-1:0] im[0:NG-1];
      for (g = 0; g < NG; g = g + 1) begin : g_group
        localparam BELOW = l == 0 ? 0 : l - 1;
        localparam LOWER = ((g >> BELOW) << BELOW) - 1;
        if (l == 0) begin : g_in
          assign re[g] = {{(PART_W - G_W) {group_re_reg[g][G_W-1]}}, group_re_reg[g]};
          assign im[g] = {{(PART_W - G_W) {group_im_reg[g][G_W-1]}}, group_im_reg[g]};
        end else if (((g >> BELOW) & 1) == 1) begin : g_add
          assign re[g] = g_early[BELOW].re[g] + g_early[BELOW].re[LOWER];
          assign im[g] = g_early[BELOW].im[g] + g_early[BELOW].im[LOWER];
        end else begin : g_pass
          assign re[g] = g_early[BELOW].re[g];
          assign im[g] = g_early[BELOW].im[g];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (tick) begin
      for (m = 0; m < NG; m = m + 1) begin
        part_re_reg[m] <= g_early[EARLY].re[m];
        part_im_reg[m] <= g_early[EARLY].im[m];
      end
    end
  end

  // prefix across the blocks
  generate
    for (l = EARLY; l <= LEVELS; l = l + 1) begin : g_late
      wire signed [S_W-1:0] re[0:NG-1];
      wire signed [S_W-1:0] im[0:NG-1];
      for (g = 0; g < NG; g = g + 1) begin : g_group
        localparam BELOW = l == 0 ? 0 : l - 1;
        localparam LOWER = ((g >> BELOW) << BELOW) - 1;
        if (l == EARLY) begin : g_in
          assign re[g] = {{(S_W - PART_W) {part_re_reg[g][PART_W-1]}}, part_re_reg[g]};
          assign im[g] = {{(S_W - PART_W) {part_im_reg[g][PART_W-1]}}, part_im_reg[g]};
        end else if (((g >> BELOW) & 1) == 1) begin : g_add
          assign re[g] = g_late[BELOW].re[g] + g_late[BELOW].re[LOWER];
          assign im[g] = g_late[BELOW].im[g] + g_late[BELOW].im[LOWER];
        end else begin : g_pass
          assign re[g] = g_late[BELOW].re[g];
          assign im[g] = g_late[BELOW].im[g];
        end
      end
    end
  endgenerate

  // running sum of the group sums since reset, modulo 2^S_W
  reg signed [S_W-1:0] running_re_reg;
  reg signed [S_W-1:0] running_im_reg;

  always @(posedge clk) begin
    if (rst) begin
      running_re_reg <= {S_W{1'b0}};
      running_im_reg <= {S_W{1'b0}};
    end else if (tick && valid_reg[6]) begin
      running_re_reg <= running_re_reg + g_late[LEVELS].re[NG-1];
      running_im_reg <= running_im_reg + g_late[LEVELS].im[NG-1];
    end
  end

  // running sums per group, newest word first in the line; a word that is
  // not valid adds nothing
  reg signed [S_W-1:0] line_re_reg[0:WORDS-1][0:NG-1];
  reg signed [S_W-1:0] line_im_reg[0:WORDS-1][0:NG-1];
  reg [WORDS-1:0] written_reg;
  integer p;

  always @(posedge clk) begin
    if (rst) written_reg <= {WORDS{1'b0}};
    else if (tick) written_reg <= {written_reg[WORDS-2:0], 1'b1};
  end

  always @(posedge clk) begin
    if (tick) begin
      for (m = 0; m < NG; m = m + 1) begin
        line_re_reg[0][m] <= valid_reg[6] ? running_re_reg + g_late[LEVELS].re[m] : running_re_reg;
        line_im_reg[0][m] <= valid_reg[6] ? running_im_reg + g_late[LEVELS].im[m] : running_im_reg;
      end
      for (p = 1; p < WORDS; p = p + 1) begin
        for (m = 0; m < NG; m = m + 1) begin
          line_re_reg[p][m] <= line_re_reg[p-1][m];
          line_im_reg[p][m] <= line_im_reg[p-1][m];
        end
      end
    end
  end

  // window of each group of the centre word as a difference of running sums
  generate
    for (g = 0; g < NG; g = g + 1) begin : g_group
      localparam CENTER = (EXTRA + AHEAD) * NG + g;
      wire signed [S_W-1:0] top_re[0:2];
      wire signed [S_W-1:0] top_im[0:2];
      wire signed [S_W-1:0] bottom_re[0:2];
      wire signed [S_W-1:0] bottom_im[0:2];
      genvar h;
      for (h = 0; h < 3; h = h + 1) begin : g_half
        localparam HALF = h == 0 ? HALF_SHORT : h == 1 ? HALF_MEDIUM : HALF_LONG;
        localparam TOP = CENTER + HALF;
        localparam TOP_WORD = WORDS - 1 - TOP / NG;
        localparam BOTTOM = CENTER - HALF - 1;
        localparam BOTTOM_WORD = WORDS - 1 - BOTTOM / NG;

        // Running sums written before the reset count as zero. Only the older
        // operand is masked, because the newer one of a word that leaves
        // valid was always written after the reset.
        assign top_re[h] = line_re_reg[TOP_WORD][TOP%NG];
        assign top_im[h] = line_im_reg[TOP_WORD][TOP%NG];
        assign bottom_re[h] = written_reg[BOTTOM_WORD] ? line_re_reg[BOTTOM_WORD][BOTTOM%NG] : {S_W{1'b0}};
        assign bottom_im[h] = written_reg[BOTTOM_WORD] ? line_im_reg[BOTTOM_WORD][BOTTOM%NG] : {S_W{1'b0}};
      end

      // Each group selects with its own copy of the code, which bounds the
      // fan-out to its own operands. keep stops synthesis merging the copies.
      reg [1:0] code_group_reg;

      (* keep *)
      always @(posedge clk) begin
        if (tick) code_group_reg <= code_reg[CODE_DEPTH];
      end

      wire short_window;
      wire medium_window;

      assign short_window  = code_group_reg == 2'd0;
      assign medium_window = code_group_reg == 2'd1;

      wire signed [S_W-1:0] top_sel_re = short_window ? top_re[0] : medium_window ? top_re[1] : top_re[2];
      wire signed [S_W-1:0] top_sel_im = short_window ? top_im[0] : medium_window ? top_im[1] : top_im[2];
      wire signed [S_W-1:0] bottom_sel_re = short_window ? bottom_re[0] : medium_window ? bottom_re[1] : bottom_re[2];
      wire signed [S_W-1:0] bottom_sel_im = short_window ? bottom_im[0] : medium_window ? bottom_im[1] : bottom_im[2];

      reg signed [S_W-1:0] sum_re_reg;
      reg signed [S_W-1:0] sum_im_reg;
      reg [9:0] theta_reg;
      wire [9:0] angle;

      // a qpsk point raised to the fourth lies at half a turn, so the sum is negated
      always @(posedge clk) begin
        if (tick) begin
          sum_re_reg <= bottom_sel_re - top_sel_re;
          sum_im_reg <= bottom_sel_im - top_sel_im;
          theta_reg  <= angle;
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

      assign m_theta[g*10+:10] = theta_reg;
    end
  endgenerate

endmodule
