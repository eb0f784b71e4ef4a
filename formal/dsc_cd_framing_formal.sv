`include "dsc_defs.vh"

module dsc_cd_framing_formal #(
    parameter P = 10,
    parameter N = 128
) (
    input                     clk,
    input                     rst,
    input                     tick,
    input                     s_valid,
    input  [`DSC_EPOCH_W-1:0] s_epoch,
    input  [         2*P-1:0] s_garbage
);

  /* verilator lint_off UNUSEDPARAM */
  `include "dsc_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam W = 1;
  localparam KEEP = OVL / 2;
  localparam IDX_W = 12;
  localparam COUNT_W = 6;
  localparam [COUNT_W-1:0] WORD_CAP = 6'd40;
  localparam [2:0] BLOCK_CAP = 3'd5;
  localparam TAG_WORDS = 20;
  localparam EPOCH_BLOCKS = 3;
  localparam [COUNT_W-1:0] DELAY = 6'd5;
  localparam signed [IDX_W-1:0] NEXT_BLOCK = HOP - 7 * ROW;

  // symbolic tagged sample and symbolic block for the epoch
  (* anyconst *) reg signed [IDX_W-1:0] tag;
  (* anyconst *) reg        [      1:0] epoch_block;

  // environment: reset first; after word 0 every tick carries a word
  reg                         init_reg = 1'b1;
  reg                         started_reg = 1'b0;
  reg                         took_last_reg = 1'b0;
  reg        [ COUNT_W-1:0]   in_words_reg = 6'd0;
  reg signed [   IDX_W-1:0]   in_first_reg = 12'sd0;

  wire                        take = tick & s_valid;
  wire                        in_open = in_words_reg < WORD_CAP;

  always @(posedge clk) begin
    init_reg <= 1'b0;
    if (rst) begin
      started_reg   <= 1'b0;
      took_last_reg <= 1'b0;
      in_words_reg  <= 6'd0;
      in_first_reg  <= 12'sd0;
    end else if (tick) begin
      took_last_reg <= s_valid;
      if (s_valid) started_reg <= 1'b1;
      if (s_valid && in_open) begin
        in_words_reg <= in_words_reg + 6'd1;
        in_first_reg <= in_first_reg + P;
      end
    end
  end

  always @(*) begin
    if (init_reg) assume (rst);
    assume (tag >= 0 && tag < TAG_WORDS * P);
    assume (epoch_block < EPOCH_BLOCKS);
    assume (!(tick && started_reg) || s_valid);
  end

  // only the tagged sample is nonzero; a word that is not taken carries anything
  wire [2*P*W-1:0] tagged_word;

  genvar lane;
  generate
    for (lane = 0; lane < P; lane = lane + 1) begin : g_input
      assign tagged_word[2*lane]   = in_open && in_first_reg + lane == tag;
      assign tagged_word[2*lane+1] = 1'b0;
    end
  endgenerate

  wire [2*P*W-1:0] s_data = take ? tagged_word : s_garbage;

  // epoch of the word that carries the first sample of the symbolic block
  reg [`DSC_EPOCH_W-1:0] epoch_expect_reg = 2'd0;

  always @(posedge clk) begin
    if (rst) epoch_expect_reg <= 2'd0;
    else if (take && epoch_block != 2'd0 && in_words_reg == 10 * epoch_block - LEAD)
      epoch_expect_reg <= s_epoch;
  end

  // framer into deframer, as connected without the transforms
  wire                    row_valid;
  wire [             2:0] row_index;
  wire [`DSC_EPOCH_W-1:0] row_epoch;
  wire [   2*(N/8)*W-1:0] row_data;
  wire                    word_valid;
  wire                    word_first;
  wire [`DSC_EPOCH_W-1:0] word_epoch;
  wire [       2*P*W-1:0] word_data;

  dsc_cd_framer #(
      .P(P),
      .N(N),
      .W(W)
  ) u_framer (
      .clk    (clk),
      .rst    (rst),
      .tick   (tick),
      .s_valid(s_valid),
      .s_epoch(s_epoch),
      .s_data (s_data),
      .m_valid(row_valid),
      .m_row  (row_index),
      .m_epoch(row_epoch),
      .m_data (row_data)
  );

  dsc_cd_deframer #(
      .P(P),
      .N(N),
      .W(W)
  ) u_deframer (
      .clk    (clk),
      .rst    (rst),
      .tick   (tick),
      .s_valid(row_valid),
      .s_row  (row_index),
      .s_epoch(row_epoch),
      .s_data (row_data),
      .m_valid(word_valid),
      .m_first(word_first),
      .m_epoch(word_epoch),
      .m_data (word_data)
  );

  // row due next: row j of block b holds samples S(b, j) to S(b, j) + ROW - 1
  reg        [        2:0] row_j_reg = 3'd0;
  reg        [        2:0] row_block_reg = 3'd0;
  reg signed [  IDX_W-1:0] row_first_reg = 12'sd0;

  wire                     row_open = row_block_reg < BLOCK_CAP;

  always @(posedge clk) begin
    if (rst) begin
      row_j_reg     <= 3'd0;
      row_block_reg <= 3'd0;
      row_first_reg <= -OVL;
    end else if (tick && row_valid && row_open) begin
      row_j_reg     <= row_j_reg + 3'd1;
      row_block_reg <= row_block_reg + (row_j_reg == 3'd7);
      row_first_reg <= row_first_reg + ((row_j_reg == 3'd7) ? NEXT_BLOCK : ROW);
    end
  end

  // word due next: output sample o of the word is input sample o - OVL/2
  reg        [COUNT_W-1:0] out_words_reg = 6'd0;
  reg        [        3:0] out_phase_reg = 4'd0;
  reg        [        2:0] out_block_reg = 3'd0;
  reg signed [  IDX_W-1:0] out_first_reg = 12'sd0;

  wire                     word_open = out_words_reg < WORD_CAP;

  always @(posedge clk) begin
    if (rst) begin
      out_words_reg <= 6'd0;
      out_phase_reg <= 4'd0;
      out_block_reg <= 3'd0;
      out_first_reg <= -KEEP;
    end else if (tick && word_valid && word_open) begin
      out_words_reg <= out_words_reg + 6'd1;
      out_phase_reg <= (out_phase_reg == 4'd9) ? 4'd0 : out_phase_reg + 4'd1;
      out_block_reg <= out_block_reg + (out_phase_reg == 4'd9);
      out_first_reg <= out_first_reg + P;
    end
  end

  // expected lanes
  wire [2*(N/8)*W-1:0] row_expect;
  wire [   2*P*W-1:0] word_expect;

  genvar n;
  generate
    for (n = 0; n < N / 8; n = n + 1) begin : g_row
      assign row_expect[2*n]   = row_open && row_first_reg + n == tag;
      assign row_expect[2*n+1] = 1'b0;
    end
    for (n = 0; n < P; n = n + 1) begin : g_word
      assign word_expect[2*n]   = word_open && out_first_reg + n == tag;
      assign word_expect[2*n+1] = 1'b0;
    end
  endgenerate

  wire row_complete = row_first_reg + ROW <= in_first_reg;
  wire row_of_block = row_open && row_block_reg == {1'b0, epoch_block};
  wire word_of_block = word_open && out_block_reg == {1'b0, epoch_block};
  wire timed = in_open && row_open && word_open;
  wire word_hit = |word_expect;

  always @(posedge clk) begin
    if (!init_reg && !rst) begin
      // framer: each row leaves on the first word at which it is complete, in order, with its samples
      if (tick && took_last_reg && timed) a_row_when_complete : assert (row_valid == row_complete);
      if (tick && !took_last_reg) a_no_row_without_word : assert (!row_valid);
      if (tick && row_valid && row_open) a_row_order : assert (row_index == row_j_reg);
      if (tick && row_valid) a_row_samples : assert (row_data == row_expect);
      if (tick && row_valid && row_of_block) a_row_epoch : assert (row_epoch == epoch_expect_reg);

      // deframer: word w leaves on the tick of word w + 4, once, with output sample o = input o - OVL/2
      if (take && timed) begin
        a_word_valid : assert (word_valid == (in_words_reg >= DELAY));
        a_word_count : assert (in_words_reg < DELAY || out_words_reg + DELAY == in_words_reg);
      end
      if (tick && !started_reg) a_no_word_before_start : assert (!word_valid);
      if (tick && word_valid && word_open) a_word_first : assert (word_first == (out_phase_reg == 4'd0));
      if (tick && word_valid) a_word_samples : assert (word_data == word_expect);
      if (tick && word_valid && word_of_block) a_word_epoch : assert (word_epoch == epoch_expect_reg);

      c_tag_out : cover (tick && word_valid && word_hit);
      c_epoch_block2 : cover (tick && word_valid && word_of_block && epoch_block == 2'd2 && word_epoch != 2'd0);
    end
  end

endmodule
