module dsc_cd_deframer_chk #(
    parameter P = 160,
    parameter N = 2048,
    parameter W = 10
) (
    input                 clk,
    input                 rst,
    input                 tick,
    input                 s_valid,
    input [          2:0] s_row,
    input [2*(N/8)*W-1:0] s_data,
    input                 m_valid,
    input                 m_first,
    input [    2*P*W-1:0] m_data
);

  // registers start from random values, so nothing is checked until a reset has been seen
  logic reset_seen;
  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  wire unchecked = rst || !reset_seen;

  localparam HOP = 10 * P;
  localparam OVL = N - HOP;
  localparam ROW = N / 8;
  localparam KEEP = 16;

  // shadow of the last rows with their numbers, counted from reset
  logic   [2*ROW*W-1:0] shadow            [KEEP];
  integer               shadow_label      [KEEP];
  integer               rows;
  integer               words;
  integer               ticks_since_first;
  logic                 armed;
  logic                 running;

  always_ff @(posedge clk) begin
    if (rst) begin
      rows              <= 0;
      words             <= 0;
      ticks_since_first <= 0;
      armed             <= 1'b0;
      running           <= 1'b0;
      for (int k = 0; k < KEEP; k++) shadow_label[k] <= -1;
    end else if (tick) begin
      if (s_valid) begin
        shadow[rows%KEEP]       <= s_data;
        shadow_label[rows%KEEP] <= rows;
        rows                    <= rows + 1;
        armed                   <= 1'b1;
      end
      if (armed) ticks_since_first <= ticks_since_first + 1;
      if (m_valid) begin
        words   <= words + 1;
        running <= 1'b1;
      end
    end
  end

  // the samples word `words` must hold
  integer             label;
  integer             position;
  logic               rows_present;
  logic   [2*P*W-1:0] expected;

  always_comb begin
    rows_present = 1'b1;
    for (int p = 0; p < P; p++) begin
      position = OVL / 2 + (words % 10) * P + p;
      label    = 8 * (words / 10) + position / ROW;
      if (shadow_label[label%KEEP] != label) rows_present = 1'b0;
      expected[2*p*W+:2*W] = shadow[label%KEEP][(position%ROW)*2*W+:2*W];
    end
  end

  rows_in_order :
  assert property (@(posedge clk) disable iff (unchecked) (tick && s_valid) |-> (s_row == rows % 8));

  first_word_three_ticks_after_first_row :
  assert property (@(posedge clk) disable iff (unchecked)
      (tick && armed && !running) |-> (m_valid == (ticks_since_first == 3)));

  word_rows_present :
  assert property (@(posedge clk) disable iff (unchecked) (tick && m_valid) |-> rows_present);

  word_holds_its_samples :
  assert property (@(posedge clk) disable iff (unchecked) (tick && m_valid) |-> (m_data == expected));

  first_marks_block :
  assert property (@(posedge clk) disable iff (unchecked) (tick && m_valid) |-> (m_first == (words % 10 == 0)));

  // tagged sample: one block sample per reset, drawn at random, leaves once at output sample
  // 10*P*b + t - OVL/2 if it is kept and never if it is discarded
  localparam TAG_BLOCKS = 4;
  localparam KEEP_SAMPLES = OVL / 2;
  integer           tag;
  integer           tag_words;
  logic   [2*W-1:0] tag_value;
  integer           tag_lane;
  logic             tag_in_word;
  logic             tag_kept;

  always_ff @(posedge clk) begin
    if (rst) begin
      tag       <= $urandom_range(TAG_BLOCKS * N - 1, 0);
      tag_words <= 0;
    end else if (tick) begin
      if (s_valid && rows == tag / ROW) tag_value <= s_data[(tag%ROW)*2*W+:2*W];
      if (m_valid && tag_in_word) tag_words <= tag_words + 1;
    end
  end

  always_comb begin
    tag_kept    = tag % N >= KEEP_SAMPLES && tag % N < KEEP_SAMPLES + HOP;
    tag_lane    = (tag / N) * HOP + tag % N - KEEP_SAMPLES - words * P;
    tag_in_word = tag_kept && tag_lane >= 0 && tag_lane < P;
  end

  tagged_sample_in_word :
  assert property (@(posedge clk) disable iff (unchecked)
      (tick && m_valid && tag_in_word) |-> (m_data[tag_lane*2*W+:2*W] == tag_value));

  tagged_sample_once :
  assert property (@(posedge clk) disable iff (unchecked)
      (tick && m_valid && words == 10 * (tag / N) + 10) |-> (tag_words == (tag_kept ? 1 : 0)));

  valid_stays_high :
  assert property (@(posedge clk) disable iff (unchecked) (tick && running) |-> m_valid);

endmodule

bind dsc_cd_deframer dsc_cd_deframer_chk #(
    .P(P),
    .N(N),
    .W(W)
) u_dsc_cd_deframer_chk (
    .clk    (clk),
    .rst    (rst),
    .tick   (tick),
    .s_valid(s_valid),
    .s_row  (s_row),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_first(m_first),
    .m_data (m_data)
);
