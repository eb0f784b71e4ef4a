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

  // fourth power of each difference
  wire signed [F_W-1:0] f_re[0:TERMS-1];
  wire signed [F_W-1:0] f_im[0:TERMS-1];

  generate
    for (t = 0; t < TERMS; t = t + 1) begin : g_term
      dsc_foe_power u_power (
          .clk      (clk),
          .tick     (tick),
          .s_re     (a_re[t]),
          .s_im     (a_im[t]),
          .s_prev_re(b_re[t]),
          .s_prev_im(b_im[t]),
          .m_re     (f_re[t]),
          .m_im     (f_im[t])
      );
    end
  endgenerate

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
          part_re_next[j] = part_re_next[j] + {{(WORD_W - F_W) {f_re[i][F_W-1]}}, f_re[i]};
          part_im_next[j] = part_im_next[j] + {{(WORD_W - F_W) {f_im[i][F_W-1]}}, f_im[i]};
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
