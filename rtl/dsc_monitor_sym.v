`include "dsc_defs.vh"

module dsc_monitor_sym #(
    parameter NUM_COMP = 16
) (
    input                           clk,
    input                           rst,
    input                           tick,
    input                           s_valid,
    input                           s_last,
    input  [NUM_COMP*`DSC_EQ_W-1:0] s_comp,
    input                           s_format,
    input  [                   8:0] s_level_a,
    input  [                   8:0] s_level_d,
    output [                  15:0] m_snr,
    output [                  15:0] m_evm,
    output                          m_done
);

  localparam EQ_W = `DSC_EQ_W;
  localparam DEC_W = 12;
  localparam SQ_W = 22;
  localparam NUM_GROUP = NUM_COMP / 4;
  localparam GROUP_W = SQ_W + 2;
  localparam WORD_W = GROUP_W + 2;
  localparam ACC_W = 44;

  // decisions and errors
  reg                       valid_dec_reg;
  reg                       last_dec_reg;
  reg  [NUM_COMP*DEC_W-1:0] decision_reg;
  reg  [NUM_COMP*DEC_W-1:0] error_reg;

  wire [         DEC_W-1:0] level_a = {3'd0, s_level_a};
  wire [         DEC_W-1:0] level_d = {3'd0, s_level_d};
  wire [         DEC_W-1:0] level_2d = {2'd0, s_level_d, 1'b0};
  wire [         DEC_W-1:0] level_3d = level_2d + level_d;

  genvar comp;
  generate
    for (comp = 0; comp < NUM_COMP; comp = comp + 1) begin : g_dec
      wire signed [EQ_W-1:0] r = s_comp[comp*EQ_W+:EQ_W];
      wire signed [DEC_W-1:0] r_wide = {{(DEC_W - EQ_W) {r[EQ_W-1]}}, r};
      wire negative = r[EQ_W-1];
      wire outer = negative ? (r_wide < -$signed(level_2d)) : (r_wide > $signed(level_2d));
      wire [DEC_W-1:0] magnitude = s_format ? (outer ? level_3d : level_d) : level_a;
      wire signed [DEC_W-1:0] decision = negative ? -$signed(magnitude) : $signed(magnitude);

      always @(posedge clk) begin
        if (tick) begin
          decision_reg[comp*DEC_W+:DEC_W] <= decision;
          error_reg[comp*DEC_W+:DEC_W]    <= r_wide - decision;
        end
      end
    end
  endgenerate

  // squares
  reg                     valid_sq_reg;
  reg                     last_sq_reg;
  reg [NUM_COMP*SQ_W-1:0] signal_sq_reg;
  reg [NUM_COMP*SQ_W-1:0] error_sq_reg;

  generate
    for (comp = 0; comp < NUM_COMP; comp = comp + 1) begin : g_sq
      wire signed [  DEC_W-1:0] decision = decision_reg[comp*DEC_W+:DEC_W];
      wire signed [  DEC_W-1:0] error = error_reg[comp*DEC_W+:DEC_W];
      // both magnitudes are below 2^11, so the squares fit in SQ_W bits
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [2*DEC_W-1:0] decision_sq = decision * decision;
      wire signed [2*DEC_W-1:0] error_sq = error * error;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        if (tick) begin
          signal_sq_reg[comp*SQ_W+:SQ_W] <= decision_sq[SQ_W-1:0];
          error_sq_reg[comp*SQ_W+:SQ_W]  <= error_sq[SQ_W-1:0];
        end
      end
    end
  endgenerate

  // sums of four, then of the word
  reg                         valid_group_reg;
  reg                         last_group_reg;
  reg [NUM_GROUP*GROUP_W-1:0] signal_group_reg;
  reg [NUM_GROUP*GROUP_W-1:0] error_group_reg;

  genvar group;
  generate
    for (group = 0; group < NUM_GROUP; group = group + 1) begin : g_group
      wire [GROUP_W-1:0] signal_sum = {2'd0, signal_sq_reg[(4*group)*SQ_W+:SQ_W]} +
          {2'd0, signal_sq_reg[(4*group+1)*SQ_W+:SQ_W]} +
          {2'd0, signal_sq_reg[(4*group+2)*SQ_W+:SQ_W]} +
          {2'd0, signal_sq_reg[(4*group+3)*SQ_W+:SQ_W]};
      wire [GROUP_W-1:0] error_sum = {2'd0, error_sq_reg[(4*group)*SQ_W+:SQ_W]} +
          {2'd0, error_sq_reg[(4*group+1)*SQ_W+:SQ_W]} +
          {2'd0, error_sq_reg[(4*group+2)*SQ_W+:SQ_W]} +
          {2'd0, error_sq_reg[(4*group+3)*SQ_W+:SQ_W]};

      always @(posedge clk) begin
        if (tick) begin
          signal_group_reg[group*GROUP_W+:GROUP_W] <= signal_sum;
          error_group_reg[group*GROUP_W+:GROUP_W]  <= error_sum;
        end
      end
    end
  endgenerate

  reg                  valid_word_reg;
  reg                  last_word_reg;
  reg     [WORD_W-1:0] signal_word_reg;
  reg     [WORD_W-1:0] error_word_reg;
  reg     [WORD_W-1:0] signal_word;
  reg     [WORD_W-1:0] error_word;
  integer              index;

  always @(*) begin
    signal_word = {WORD_W{1'b0}};
    error_word  = {WORD_W{1'b0}};
    for (index = 0; index < NUM_GROUP; index = index + 1) begin
      signal_word = signal_word + {2'd0, signal_group_reg[index*GROUP_W+:GROUP_W]};
      error_word  = error_word + {2'd0, error_group_reg[index*GROUP_W+:GROUP_W]};
    end
  end

  always @(posedge clk) begin
    if (tick) begin
      signal_word_reg <= signal_word;
      error_word_reg  <= error_word;
    end
  end

  // window sums
  reg [ACC_W-1:0] signal_acc_reg;
  reg [ACC_W-1:0] error_acc_reg;
  reg [ACC_W-1:0] signal_total_reg;
  reg [ACC_W-1:0] error_total_reg;
  reg start_reg;
  wire [ACC_W-1:0] signal_add = valid_word_reg ? {{(ACC_W - WORD_W) {1'b0}}, signal_word_reg} :
      {ACC_W{1'b0}};
  wire [ACC_W-1:0] error_add = valid_word_reg ? {{(ACC_W - WORD_W) {1'b0}}, error_word_reg} :
      {ACC_W{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      valid_dec_reg   <= 1'b0;
      last_dec_reg    <= 1'b0;
      valid_sq_reg    <= 1'b0;
      last_sq_reg     <= 1'b0;
      valid_group_reg <= 1'b0;
      last_group_reg  <= 1'b0;
      valid_word_reg  <= 1'b0;
      last_word_reg   <= 1'b0;
      signal_acc_reg  <= {ACC_W{1'b0}};
      error_acc_reg   <= {ACC_W{1'b0}};
      start_reg       <= 1'b0;
    end else if (tick) begin
      valid_dec_reg   <= s_valid;
      last_dec_reg    <= s_last;
      valid_sq_reg    <= valid_dec_reg;
      last_sq_reg     <= last_dec_reg;
      valid_group_reg <= valid_sq_reg;
      last_group_reg  <= last_sq_reg;
      valid_word_reg  <= valid_group_reg;
      last_word_reg   <= last_group_reg;
      start_reg       <= last_word_reg;
      if (last_word_reg) begin
        signal_acc_reg <= {ACC_W{1'b0}};
        error_acc_reg  <= {ACC_W{1'b0}};
      end else begin
        signal_acc_reg <= signal_acc_reg + signal_add;
        error_acc_reg  <= error_acc_reg + error_add;
      end
    end
  end

  always @(posedge clk) begin
    if (tick && last_word_reg) begin
      signal_total_reg <= signal_acc_reg + signal_add;
      error_total_reg  <= error_acc_reg + error_add;
    end
  end

  // snr, and evm as the root of the inverse ratio
  wire        snr_done;
  wire        ratio_done;
  wire [31:0] ratio;
  wire        root_done;
  reg         root_started_reg;
  wire        root_start = ratio_done & ~root_started_reg;

  dsc_monitor_div #(
      .IN_W (ACC_W),
      .K    (8),
      .OUT_W(16)
  ) u_snr (
      .clk       (clk),
      .rst       (rst),
      .tick      (tick),
      .start     (start_reg),
      .s_num     (signal_total_reg),
      .s_den     (error_total_reg),
      .done      (snr_done),
      .m_quotient(m_snr)
  );

  dsc_monitor_div #(
      .IN_W (ACC_W),
      .K    (32),
      .OUT_W(32)
  ) u_ratio (
      .clk       (clk),
      .rst       (rst),
      .tick      (tick),
      .start     (start_reg),
      .s_num     (error_total_reg),
      .s_den     (signal_total_reg),
      .done      (ratio_done),
      .m_quotient(ratio)
  );

  always @(posedge clk) begin
    if (rst || (tick && start_reg)) begin
      root_started_reg <= 1'b0;
    end else if (tick && root_start) begin
      root_started_reg <= 1'b1;
    end
  end

  dsc_monitor_sqrt u_root (
      .clk    (clk),
      .rst    (rst),
      .tick   (tick),
      .start  (root_start),
      .s_value(ratio),
      .done   (root_done),
      .m_root (m_evm)
  );

  assign m_done = snr_done & root_done & root_started_reg;

endmodule
