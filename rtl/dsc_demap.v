`include "dsc_defs.vh"

module dsc_demap #(
    parameter P = 160
) (
    input                    clk,
    input                    rst,
    input                    tick,
    input                    s_cpr_valid,
    input                    s_cpr_first,
    input  [            1:0] s_cpr_epoch,
    input  [P*`DSC_EQ_W-1:0] s_cpr_x,
    input  [P*`DSC_EQ_W-1:0] s_cpr_y,
    input  [           31:0] cfg_demap_ctrl,
    input  [           31:0] cfg_demap_scale,
    input  [           31:0] cfg_demap_level,
    output                   m_llr_valid,
    output [            1:0] m_llr_mode,
    output [      P*4*5-1:0] m_llr_data,
    output                   m_demap_valid,
    output                   m_demap_first,
    output [            1:0] m_demap_epoch
);

  localparam SYMS = P / 2;
  localparam EW = `DSC_EQ_W;
  localparam LATENCY = 6;

  // fields; the other bits of the words are reserved
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] ctrl_word = cfg_demap_ctrl;
  wire [31:0] scale_word = cfg_demap_scale;
  wire [31:0] level_word = cfg_demap_level;
  /* verilator lint_on UNUSEDSIGNAL */

  reg  [ 1:0] epoch_reg;
  reg         format_reg;
  reg         diff_reg;
  reg  [11:0] scale_x_reg;
  reg  [11:0] scale_y_reg;
  reg  [ 8:0] level_reg;

  wire        load = s_cpr_valid && s_cpr_first && s_cpr_epoch != epoch_reg;

  always @(posedge clk) begin
    if (rst) begin
      epoch_reg <= 2'd0;
      format_reg <= ctrl_word[0];
      diff_reg <= ctrl_word[1];
      scale_x_reg <= scale_word[11:0];
      scale_y_reg <= scale_word[27:16];
      level_reg <= level_word[8:0];
    end else if (tick && load) begin
      epoch_reg <= s_cpr_epoch;
      format_reg <= ctrl_word[0];
      diff_reg <= ctrl_word[1];
      scale_x_reg <= scale_word[11:0];
      scale_y_reg <= scale_word[27:16];
      level_reg <= level_word[8:0];
    end
  end

  wire            format_word = load ? ctrl_word[0] : format_reg;
  wire            diff_word = load ? ctrl_word[1] : diff_reg;
  wire [    11:0] scale_x_word = load ? scale_word[11:0] : scale_x_reg;
  wire [    11:0] scale_y_word = load ? scale_word[27:16] : scale_y_reg;
  wire [     8:0] level_word_in = load ? level_word[8:0] : level_reg;

  // last symbol of the last valid word, zero after reset
  reg             hist_valid_reg;
  reg  [2*EW-1:0] last_x_reg;
  reg  [2*EW-1:0] last_y_reg;

  always @(posedge clk) begin
    if (rst) hist_valid_reg <= 1'b0;
    else if (tick && s_cpr_valid) hist_valid_reg <= 1'b1;
  end

  always @(posedge clk) begin
    if (tick && s_cpr_valid) begin
      last_x_reg <= s_cpr_x[P*EW-1-:2*EW];
      last_y_reg <= s_cpr_y[P*EW-1-:2*EW];
    end
  end

  // input stage
  reg [P*EW-1:0] in_x_reg;
  reg [P*EW-1:0] in_y_reg;
  reg [2*EW-1:0] in_prev_x_reg;
  reg [2*EW-1:0] in_prev_y_reg;

  always @(posedge clk) begin
    if (tick) begin
      in_x_reg <= s_cpr_x;
      in_y_reg <= s_cpr_y;
      in_prev_x_reg <= hist_valid_reg ? last_x_reg : {2 * EW{1'b0}};
      in_prev_y_reg <= hist_valid_reg ? last_y_reg : {2 * EW{1'b0}};
    end
  end

  // sideband and fields follow the word
  reg [LATENCY:1] valid_reg;
  reg [LATENCY:1] first_reg;
  reg [1:0] epoch_d_reg[1:LATENCY];
  reg [LATENCY-1:1] format_d_reg;
  reg [3:1] diff_d_reg;
  reg [8:0] level_d_reg[1:3];
  reg [11:0] scale_x_d_reg[1:4];
  reg [11:0] scale_y_d_reg[1:4];
  integer s;

  always @(posedge clk) begin
    if (rst) valid_reg <= {LATENCY{1'b0}};
    else if (tick) valid_reg <= {valid_reg[LATENCY-1:1], s_cpr_valid};
  end

  always @(posedge clk) begin
    if (rst) begin
      first_reg <= {LATENCY{1'b0}};
      for (s = 1; s <= LATENCY; s = s + 1) epoch_d_reg[s] <= 2'd0;
    end else if (tick) begin
      first_reg <= {first_reg[LATENCY-1:1], s_cpr_first};
      epoch_d_reg[1] <= s_cpr_epoch;
      for (s = 2; s <= LATENCY; s = s + 1) epoch_d_reg[s] <= epoch_d_reg[s-1];
    end
  end

  always @(posedge clk) begin
    if (tick) begin
      format_d_reg <= {format_d_reg[LATENCY-2:1], format_word};
      diff_d_reg <= {diff_d_reg[2:1], diff_word};
      level_d_reg[1] <= level_word_in;
      scale_x_d_reg[1] <= scale_x_word;
      scale_y_d_reg[1] <= scale_y_word;
      for (s = 2; s <= 3; s = s + 1) level_d_reg[s] <= level_d_reg[s-1];
      for (s = 2; s <= 4; s = s + 1) begin
        scale_x_d_reg[s] <= scale_x_d_reg[s-1];
        scale_y_d_reg[s] <= scale_y_d_reg[s-1];
      end
    end
  end

  // one symbol per position and polarization
  wire out_load = valid_reg[LATENCY-1];

  genvar k;
  generate
    for (k = 0; k < P; k = k + 1) begin : g_sym
      localparam POL = k / SYMS;
      localparam POS = k % SYMS;
      wire [2*EW-1:0] symbol = POL == 0 ? in_x_reg[2*POS*EW+:2*EW] : in_y_reg[2*POS*EW+:2*EW];
      wire [2*EW-1:0] prev;
      if (POS == 0) begin : g_first
        assign prev = POL == 0 ? in_prev_x_reg : in_prev_y_reg;
      end else begin : g_inner
        assign prev = POL == 0 ? in_x_reg[2*(POS-1)*EW+:2*EW] : in_y_reg[2*(POS-1)*EW+:2*EW];
      end

      dsc_demap_sym u_sym (
          .clk      (clk),
          .tick     (tick),
          .s_re     (symbol[0+:EW]),
          .s_im     (symbol[EW+:EW]),
          .s_prev_re(prev[0+:EW]),
          .s_prev_im(prev[EW+:EW]),
          .s_format (format_d_reg[3]),
          .s_diff   (diff_d_reg[3]),
          .s_level  (level_d_reg[3]),
          .s_scale  (POL == 0 ? scale_x_d_reg[4] : scale_y_d_reg[4]),
          .s_load   (out_load),
          .m_llr    (m_llr_data[k*20+:20])
      );
    end
  endgenerate

  // output port
  reg [1:0] mode_reg;
  reg       llr_valid_reg;

  // The tag takes the format of epoch 0 in reset, as the fields do, so it is
  // known from reset on and does not change at the first word after it.
  always @(posedge clk) begin
    if (rst) mode_reg <= {1'b0, ctrl_word[0]};
    else if (tick && out_load) mode_reg <= {1'b0, format_d_reg[LATENCY-1]};
  end

  always @(posedge clk) begin
    if (rst) llr_valid_reg <= 1'b0;
    else llr_valid_reg <= tick && out_load;
  end

  assign m_llr_valid = llr_valid_reg;
  assign m_llr_mode = mode_reg;
  assign m_demap_valid = valid_reg[LATENCY];
  assign m_demap_first = first_reg[LATENCY];
  assign m_demap_epoch = epoch_d_reg[LATENCY];

endmodule
