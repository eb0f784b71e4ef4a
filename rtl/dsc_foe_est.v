`include "dsc_defs.vh"

module dsc_foe_est #(
    parameter SYMS = 80,
    parameter E    = 8
) (
    input                         clk,
    input                         rst,
    input                         tick,
    input                         s_valid,
    input                         s_window_first,
    input                         s_window_last,
    input                         s_window_track,
    // only the chosen positions feed the estimator
    /* verilator lint_off UNUSEDSIGNAL */
    input  [SYMS*2*`DSC_EQ_W-1:0] s_x,
    input  [SYMS*2*`DSC_EQ_W-1:0] s_y,
    /* verilator lint_on UNUSEDSIGNAL */
    input  [     2*`DSC_EQ_W-1:0] s_prev_x,
    input  [     2*`DSC_EQ_W-1:0] s_prev_y,
    output                        m_valid,
    output                        m_tracked,
    output [                19:0] m_estimate
);

  localparam EW = `DSC_EQ_W;
  localparam STRIDE = SYMS / E;
  localparam TERMS = 2 * E;
  localparam PARTS = (TERMS + 3) / 4;
  localparam PROD_W = 2 * EW;
  localparam F_W = 24;
  localparam WORD_W = F_W + 4;
  localparam ACC_W = 40;
  localparam ATAN_STAGES = 12;

  // chosen symbol and the one before it, per term (x terms first)
  wire signed [EW-1:0] a_re[0:TERMS-1];
  wire signed [EW-1:0] a_im[0:TERMS-1];
  wire signed [EW-1:0] b_re[0:TERMS-1];
  wire signed [EW-1:0] b_im[0:TERMS-1];

  genvar t;
  generate
    for (t = 0; t < TERMS; t = t + 1) begin : g_pick
      localparam POL = t / E;
      localparam K = (t % E) * STRIDE;
      if (K == 0) begin : g_first
        assign b_re[t] = POL == 0 ? s_prev_x[0+:EW] : s_prev_y[0+:EW];
        assign b_im[t] = POL == 0 ? s_prev_x[EW+:EW] : s_prev_y[EW+:EW];
      end else begin : g_inner
        assign b_re[t] = POL == 0 ? s_x[2*(K-1)*EW+:EW] : s_y[2*(K-1)*EW+:EW];
        assign b_im[t] = POL == 0 ? s_x[(2*(K-1)+1)*EW+:EW] : s_y[(2*(K-1)+1)*EW+:EW];
      end
      assign a_re[t] = POL == 0 ? s_x[2*K*EW+:EW] : s_y[2*K*EW+:EW];
      assign a_im[t] = POL == 0 ? s_x[(2*K+1)*EW+:EW] : s_y[(2*K+1)*EW+:EW];
    end
  endgenerate

  function signed [11:0] clamp_d;
    input signed [PROD_W-7:0] value;
    begin
      if (value > 2047) clamp_d = 12'sd2047;
      else if (value < -2047) clamp_d = -12'sd2047;
      else clamp_d = value[11:0];
    end
  endfunction

  function signed [11:0] clamp_q;
    input signed [15:0] value;
    begin
      if (value > 16'sd2047) clamp_q = 12'sd2047;
      else if (value < -16'sd2047) clamp_q = -12'sd2047;
      else clamp_q = value[11:0];
    end
  endfunction

  reg signed [PROD_W-1:0] p_rr_reg[0:TERMS-1];
  reg signed [PROD_W-1:0] p_ii_reg[0:TERMS-1];
  reg signed [PROD_W-1:0] p_ir_reg[0:TERMS-1];
  reg signed [PROD_W-1:0] p_ri_reg[0:TERMS-1];
  reg signed [11:0] d_re_reg[0:TERMS-1];
  reg signed [11:0] d_im_reg[0:TERMS-1];
  reg signed [23:0] d_rr_reg[0:TERMS-1];
  reg signed [23:0] d_ii_reg[0:TERMS-1];
  reg signed [23:0] d_ri_reg[0:TERMS-1];
  reg signed [11:0] q_re_reg[0:TERMS-1];
  reg signed [11:0] q_im_reg[0:TERMS-1];
  reg signed [23:0] q_rr_reg[0:TERMS-1];
  reg signed [23:0] q_ii_reg[0:TERMS-1];
  reg signed [23:0] q_ri_reg[0:TERMS-1];
  reg signed [F_W-1:0] f_re_reg[0:TERMS-1];
  reg signed [F_W-1:0] f_im_reg[0:TERMS-1];
  reg signed [WORD_W-1:0] part_re_reg[0:PARTS-1];
  reg signed [WORD_W-1:0] part_im_reg[0:PARTS-1];
  reg signed [WORD_W-1:0] word_re_reg;
  reg signed [WORD_W-1:0] word_im_reg;
  reg signed [ACC_W-1:0] acc_re_reg;
  reg signed [ACC_W-1:0] acc_im_reg;

  // flags from the products to the word sum: valid, first and last of a window
  reg [3:0] flag_reg[0:7];
  reg [ATAN_STAGES-1:0] done_reg;
  reg [ATAN_STAGES-1:0] tracked_reg;

  wire signed [PROD_W:0] d_re_sum[0:TERMS-1];
  wire signed [PROD_W:0] d_im_sum[0:TERMS-1];
  wire signed [24:0] q_re_sum[0:TERMS-1];
  wire signed [24:0] q_im_sum[0:TERMS-1];

  generate
    for (t = 0; t < TERMS; t = t + 1) begin : g_round
      assign d_re_sum[t] = p_rr_reg[t] + p_ii_reg[t] + 64;
      assign d_im_sum[t] = p_ir_reg[t] - p_ri_reg[t] + 64;
      assign q_re_sum[t] = d_rr_reg[t] - d_ii_reg[t] + 256;
      assign q_im_sum[t] = 2 * d_ri_reg[t] + 256;
    end
  endgenerate

  reg signed [WORD_W-1:0] part_re_next[0:PARTS-1];
  reg signed [WORD_W-1:0] part_im_next[0:PARTS-1];
  reg signed [WORD_W-1:0] word_re_next;
  reg signed [WORD_W-1:0] word_im_next;
  integer i;
  integer j;

  always @(*) begin
    for (j = 0; j < PARTS; j = j + 1) begin
      part_re_next[j] = 0;
      part_im_next[j] = 0;
      for (i = 4 * j; i < 4 * j + 4; i = i + 1) begin
        if (i < TERMS) begin
          part_re_next[j] = part_re_next[j] + {{(WORD_W - F_W) {f_re_reg[i][F_W-1]}}, f_re_reg[i]};
          part_im_next[j] = part_im_next[j] + {{(WORD_W - F_W) {f_im_reg[i][F_W-1]}}, f_im_reg[i]};
        end
      end
    end
    word_re_next = 0;
    word_im_next = 0;
    for (j = 0; j < PARTS; j = j + 1) begin
      word_re_next = word_re_next + part_re_reg[j];
      word_im_next = word_im_next + part_im_reg[j];
    end
  end

  always @(posedge clk) begin
    if (tick) begin
      for (i = 0; i < TERMS; i = i + 1) begin
        // difference products
        p_rr_reg[i] <= a_re[i] * b_re[i];
        p_ii_reg[i] <= a_im[i] * b_im[i];
        p_ir_reg[i] <= a_im[i] * b_re[i];
        p_ri_reg[i] <= a_re[i] * b_im[i];

        // difference, rounded to 12 bits
        d_re_reg[i] <= clamp_d(d_re_sum[i][PROD_W:7]);
        d_im_reg[i] <= clamp_d(d_im_sum[i][PROD_W:7]);

        // square
        d_rr_reg[i] <= d_re_reg[i] * d_re_reg[i];
        d_ii_reg[i] <= d_im_reg[i] * d_im_reg[i];
        d_ri_reg[i] <= d_re_reg[i] * d_im_reg[i];
        q_re_reg[i] <= clamp_q(q_re_sum[i][24:9]);
        q_im_reg[i] <= clamp_q(q_im_sum[i][24:9]);

        // fourth power
        q_rr_reg[i] <= q_re_reg[i] * q_re_reg[i];
        q_ii_reg[i] <= q_im_reg[i] * q_im_reg[i];
        q_ri_reg[i] <= q_re_reg[i] * q_im_reg[i];
        f_re_reg[i] <= q_rr_reg[i] - q_ii_reg[i];
        f_im_reg[i] <= 2 * q_ri_reg[i];
      end

      // word sum
      for (j = 0; j < PARTS; j = j + 1) begin
        part_re_reg[j] <= part_re_next[j];
        part_im_reg[j] <= part_im_next[j];
      end
      word_re_reg <= word_re_next;
      word_im_reg <= word_im_next;
    end
  end

  // window accumulation
  wire word_valid = flag_reg[7][0];
  wire word_first = flag_reg[7][1];
  wire word_last = flag_reg[7][2];
  wire word_track = flag_reg[7][3];

  always @(posedge clk) begin
    if (tick && word_valid) begin
      acc_re_reg <= (word_first ? {ACC_W{1'b0}} : acc_re_reg) + {{(ACC_W - WORD_W) {word_re_reg[WORD_W-1]}}, word_re_reg};
      acc_im_reg <= (word_first ? {ACC_W{1'b0}} : acc_im_reg) + {{(ACC_W - WORD_W) {word_im_reg[WORD_W-1]}}, word_im_reg};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      for (i = 0; i < 8; i = i + 1) flag_reg[i] <= 4'b0000;
      done_reg <= {ATAN_STAGES{1'b0}};
      tracked_reg <= {ATAN_STAGES{1'b0}};
    end else if (tick) begin
      flag_reg[0] <= {s_window_track, s_window_last, s_window_first, s_valid};
      for (i = 1; i < 8; i = i + 1) flag_reg[i] <= flag_reg[i-1];
      done_reg <= {done_reg[ATAN_STAGES-2:0], word_valid & word_last};
      // TRACK of the fields that the window's last word was taken with
      tracked_reg <= {tracked_reg[ATAN_STAGES-2:0], word_valid & word_last & word_track};
    end
  end

  // angle of the window sum
  wire [15:0] angle;

  dsc_cpr_atan #(
      .IN_W(ACC_W),
      .W   (16),
      .ITER(16),
      .Z   (20)
  ) u_atan (
      .clk    (clk),
      .tick   (tick),
      .s_re   (acc_re_reg),
      .s_im   (acc_im_reg),
      .m_angle(angle)
  );

  assign m_valid = done_reg[ATAN_STAGES-1];
  assign m_tracked = tracked_reg[ATAN_STAGES-1];
  assign m_estimate = {{2{angle[15]}}, angle, 2'b00};

endmodule
