`include "dsc_defs.vh"

module dsc_cd_framing_formal #(
    parameter P = 10,
    parameter N = 128,
    parameter MID_RESET = 1
) (
    input                    clk,
    input                    rst,
    input                    tick,
    input                    s_valid,
    input [`DSC_EPOCH_W-1:0] s_epoch,
    input [         2*P-1:0] s_data,
    input                    pick
);

  /* verilator lint_off UNUSEDPARAM */
  `include "dsc_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam W = 1;
  localparam KEEP = OVL / 2;
  localparam LAG_W = 12;
  localparam signed [LAG_W-1:0] NEXT_BLOCK = HOP - 7 * ROW;
  localparam [2:0] DELAY = 3'd5;
  localparam [3:0] LATCH_PHASE = LATCH_POS;

  // row schedule of cd.rst: row j is complete on word 10b + C_j and leaves on 10b + E_j, and the
  // next stage takes it on the following word
  function integer floor_div;
    input integer value;
    input integer divisor;
    floor_div = (value + 64 * divisor) / divisor - 64;
  endfunction

  function integer row_leave;
    input integer row;
    integer i;
    integer e;
    begin
      e = floor_div(-OVL + ROW - 1, P);
      if (e < 0) e = 0;
      for (i = 1; i <= row; i = i + 1)
      if (floor_div(-OVL + (i + 1) * ROW - 1, P) > e + 1)
        e = floor_div(-OVL + (i + 1) * ROW - 1, P);
      else e = e + 1;
      row_leave = e;
    end
  endfunction

  function integer row_lag;
    input integer row;
    row_lag = (row_leave(row) + 1) * P + OVL - row * ROW;
  endfunction

  localparam WORD_LAG = DELAY * P + KEEP;
  localparam REF_WORDS = (N + P - 1) / P + 1;
  localparam REF_SAMPLES = REF_WORDS * P;

  // environment: reset first; after word 0 every tick carries a word
  reg init_reg = 1'b1;
  reg started_reg = 1'b0;
  reg took_last_reg = 1'b0;
  reg [2:0] in_count_reg = 3'd0;
  reg [3:0] in_phase_reg = 4'd0;

  wire take = tick & s_valid;
  wire latch_word = take && in_phase_reg == LATCH_PHASE;

  always @(posedge clk) begin
    init_reg <= 1'b0;
    if (rst) begin
      started_reg   <= 1'b0;
      took_last_reg <= 1'b0;
      in_count_reg  <= 3'd0;
      in_phase_reg  <= 4'd0;
    end else if (tick) begin
      took_last_reg <= s_valid;
      if (s_valid) begin
        started_reg  <= 1'b1;
        in_count_reg <= (in_count_reg == DELAY) ? DELAY : in_count_reg + 3'd1;
        in_phase_reg <= (in_phase_reg == 4'd9) ? 4'd0 : in_phase_reg + 4'd1;
      end
    end
  end

  always @(*) begin
    if (init_reg) assume (rst);
    if (!MID_RESET && !init_reg) assume (!rst);
    assume (!(tick && started_reg) || s_valid);
  end

  // framer into deframer, as connected without the transforms
  wire row_valid;
  wire [2:0] row_index;
  wire [`DSC_EPOCH_W-1:0] row_epoch;
  wire [2*(N/8)*W-1:0] row_data;
  wire word_valid;
  wire word_first;
  wire [`DSC_EPOCH_W-1:0] word_epoch;
  wire [2*P*W-1:0] word_data;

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

  // The harness counts in samples relative to the row and word on the outputs, so its state is
  // bounded: lag is the input samples taken minus the first sample of the row, or of the word,
  // whose output sample o is input sample o - OVL/2.
  wire row_taken = tick && row_valid;
  wire word_taken = tick && word_valid;

  reg [2:0] row_j_reg = 3'd0;
  reg [3:0] out_phase_reg = 4'd0;
  reg signed [LAG_W-1:0] row_lag_reg = 12'sd0;
  reg signed [LAG_W-1:0] word_lag_reg = 12'sd0;

  wire signed [LAG_W-1:0] row_step = (row_j_reg == 3'd7) ? NEXT_BLOCK : ROW;
  wire signed [LAG_W-1:0] row_back = row_taken ? row_step : 12'sd0;
  wire signed [LAG_W-1:0] word_back = word_taken ? P : 12'sd0;
  wire signed [LAG_W-1:0] in_ahead = take ? P : 12'sd0;

  always @(posedge clk) begin
    if (rst) begin
      row_j_reg     <= 3'd0;
      out_phase_reg <= 4'd0;
      row_lag_reg   <= OVL;
      word_lag_reg  <= KEEP;
    end else begin
      if (row_taken) row_j_reg <= row_j_reg + 3'd1;
      if (word_taken) out_phase_reg <= (out_phase_reg == 4'd9) ? 4'd0 : out_phase_reg + 4'd1;
      row_lag_reg  <= row_lag_reg + in_ahead - row_back;
      word_lag_reg <= word_lag_reg + in_ahead - word_back;
    end
  end

  // reference delay line of the last input words, unwritten words as zero, oldest first
  reg [REF_WORDS*2*P*W-1:0] ref_reg;
  reg [REF_WORDS-1:0] ref_filled_reg = {REF_WORDS{1'b0}};
  wire [REF_WORDS*2*P*W-1:0] ref_window;

  always @(posedge clk) begin
    if (rst) ref_filled_reg <= {REF_WORDS{1'b0}};
    else if (take) ref_filled_reg <= {1'b1, ref_filled_reg[REF_WORDS-1:1]};
    if (take) ref_reg <= {s_data, ref_reg[REF_WORDS*2*P*W-1:2*P*W]};
  end

  genvar k;
  generate
    for (k = 0; k < REF_WORDS; k = k + 1) begin : g_ref
      assign ref_window[k*2*P*W+:2*P*W] = ref_reg[k*2*P*W+:2*P*W] & {2 * P * W{ref_filled_reg[k]}};
    end
  endgenerate

  // row j on the outputs starts row_lag(j) samples before the next input sample, and the word
  // DELAY * P + OVL/2 samples before it
  wire [2*(N/8)*W-1:0] row_candidates[0:7];
  wire signed [LAG_W-1:0] row_lags[0:7];

  genvar j;
  generate
    for (j = 0; j < 8; j = j + 1) begin : g_row_ref
      assign row_candidates[j] = ref_window[(REF_SAMPLES-row_lag(j))*2*W+:2*(N/8)*W];
      assign row_lags[j] = row_lag(j);
    end
  endgenerate

  wire [2*(N/8)*W-1:0] row_expect = row_candidates[row_j_reg];
  wire [2*P*W-1:0] word_expect = ref_window[(REF_SAMPLES-WORD_LAG)*2*W+:2*P*W];

  // blocks whose first word has been taken (block 0 at reset) minus blocks that have left
  reg [2:0] row_blocks_reg = 3'd1;
  reg [2:0] word_blocks_reg = 3'd1;
  reg row_block0_reg = 1'b1;
  reg word_block0_reg = 1'b1;
  wire row_block_done = row_taken && row_j_reg == 3'd7;
  wire word_block_done = word_taken && out_phase_reg == 4'd9;

  always @(posedge clk) begin
    if (rst) begin
      row_blocks_reg  <= 3'd1;
      word_blocks_reg <= 3'd1;
      row_block0_reg  <= 1'b1;
      word_block0_reg <= 1'b1;
    end else begin
      row_blocks_reg  <= row_blocks_reg + latch_word - row_block_done;
      word_blocks_reg <= word_blocks_reg + latch_word - word_block_done;
      if (row_block_done) row_block0_reg <= 1'b0;
      if (word_block_done) word_block0_reg <= 1'b0;
    end
  end

  // epoch of the first word of one block chosen by pick, and how many blocks leave before it
  reg picked_reg = 1'b0;
  reg [`DSC_EPOCH_W-1:0] picked_epoch_reg = 2'd0;
  reg signed [3:0] row_ahead_reg = 4'sd0;
  reg signed [3:0] word_ahead_reg = 4'sd0;
  wire pick_now = latch_word && pick && !picked_reg;

  always @(posedge clk) begin
    if (rst) begin
      picked_reg <= 1'b0;
    end else if (pick_now) begin
      picked_reg       <= 1'b1;
      picked_epoch_reg <= s_epoch;
      row_ahead_reg    <= $signed({1'b0, row_blocks_reg}) - row_block_done;
      word_ahead_reg   <= $signed({1'b0, word_blocks_reg}) - word_block_done;
    end else begin
      if (row_block_done && row_ahead_reg >= 0) row_ahead_reg <= row_ahead_reg - 4'sd1;
      if (word_block_done && word_ahead_reg >= 0) word_ahead_reg <= word_ahead_reg - 4'sd1;
    end
  end

  wire row_complete = row_lag_reg >= ROW;
  wire row_of_pick = picked_reg && row_ahead_reg == 0;
  wire word_of_pick = picked_reg && word_ahead_reg == 0;

  always @(posedge clk) begin
    if (!init_reg && !rst) begin
      // framer: each row leaves on the first word at which it is complete, in order, with its samples
      if (tick && took_last_reg) a_row_when_complete : assert (row_valid == row_complete);
      if (tick && !took_last_reg) a_no_row_without_word : assert (!row_valid);
      if (row_taken) a_row_order : assert (row_index == row_j_reg);
      if (row_taken) a_row_lag : assert (row_lag_reg == row_lags[row_j_reg]);
      if (row_taken) a_row_samples : assert (row_data == row_expect);
      if (row_taken && row_block0_reg) a_row_epoch0 : assert (row_epoch == 2'd0);
      if (row_taken && row_of_pick) a_row_epoch : assert (row_epoch == picked_epoch_reg);

      // deframer: word w leaves on the tick of word w + 4 with output sample o = input o - OVL/2
      if (take) a_word_valid : assert (word_valid == (in_count_reg == DELAY));
      if (take && in_count_reg == DELAY) a_word_lag : assert (word_lag_reg == DELAY * P + KEEP);
      if (tick && !started_reg) a_no_word_before_start : assert (!word_valid);
      if (word_taken) a_word_first : assert (word_first == (out_phase_reg == 4'd0));
      if (word_taken) a_word_samples : assert (word_data == word_expect);
      if (word_taken && word_block0_reg) a_word_epoch0 : assert (word_epoch == 2'd0);
      if (word_taken && word_of_pick) a_word_epoch : assert (word_epoch == picked_epoch_reg);

      c_data_out : cover (word_taken && word_data[0] && word_data[2*P-1]);
      c_picked_out : cover (word_taken && word_of_pick && !word_block0_reg && word_epoch != 2'd0);
    end
  end

endmodule
