module dsc_cd_framer_chk #(
    parameter P = 160,
    parameter N = 2048,
    parameter W = 10
) (
    input                 clk,
    input                 rst,
    input                 tick,
    input                 s_valid,
    input [    2*P*W-1:0] s_data,
    input                 m_valid,
    input [          2:0] m_row,
    input [2*(N/8)*W-1:0] m_data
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

  // shadow of the last words, counted from the first valid word after reset
  logic   [2*P*W-1:0] shadow    [KEEP];
  integer             words;
  integer             rows;
  logic               started;
  logic               took_last;

  always_ff @(posedge clk) begin
    if (rst) begin
      words     <= 0;
      rows      <= 0;
      started   <= 1'b0;
      took_last <= 1'b0;
    end else if (tick) begin
      took_last <= s_valid;
      if (s_valid) begin
        shadow[words%KEEP] <= s_data;
        words              <= words + 1;
        started            <= 1'b1;
      end
      if (m_valid) rows <= rows + 1;
    end
  end

  // the row due next and the samples it must hold
  integer               block;
  integer               first_sample;
  integer               sample;
  logic                 complete;
  logic   [2*ROW*W-1:0] expected;

  always_comb begin
    block        = rows / 8;
    first_sample = HOP * block - OVL + (rows % 8) * ROW;
    complete     = first_sample + ROW <= words * P;
    for (int n = 0; n < ROW; n++) begin
      sample = first_sample + n;
      if (sample < 0) expected[2*n*W+:2*W] = '0;
      else expected[2*n*W+:2*W] = shadow[(sample/P)%KEEP][(sample%P)*2*W+:2*W];
    end
  end

  // a row leaves on the first word at which it is complete, in order, with its own samples
  row_leaves_when_complete :
  assert property (@(posedge clk) disable iff (unchecked) (tick && took_last) |-> (m_valid == complete));

  no_row_without_word :
  assert property (@(posedge clk) disable iff (unchecked) (tick && !took_last) |-> !m_valid);

  rows_in_order :
  assert property (@(posedge clk) disable iff (unchecked) (tick && m_valid) |-> (m_row == rows % 8));

  row_holds_its_samples :
  assert property (@(posedge clk) disable iff (unchecked) (tick && m_valid) |-> (m_data == expected));

  // the shadow is deep enough for every row the framer can hold
  shadow_covers_row :
  assert property (@(posedge clk) disable iff (unchecked)
      (tick && m_valid) |-> (first_sample < 0 || words - first_sample / P <= KEEP));

  // tagged sample: one input sample per reset, drawn at random, must leave once in every block that
  // holds it, at its own lane, and row 0 of the first block after it closes the count
  localparam TAG_WORDS = 40;
  integer           tag;
  integer           tag_rows;
  logic   [2*W-1:0] tag_value;
  integer           tag_offset;
  logic             tag_in_row;

  function automatic integer blocks_holding(input integer sample);
    integer count = 0;
    for (int b = 0; HOP * b - OVL <= sample; b++) if (sample < HOP * b - OVL + N) count++;
    return count;
  endfunction

  always_ff @(posedge clk) begin
    if (rst) begin
      tag      <= $urandom_range(TAG_WORDS * P - 1, 0);
      tag_rows <= 0;
    end else if (tick) begin
      if (s_valid && words == tag / P) tag_value <= s_data[(tag%P)*2*W+:2*W];
      if (m_valid && tag_in_row) tag_rows <= tag_rows + 1;
    end
  end

  always_comb begin
    tag_offset = tag - first_sample;
    tag_in_row = tag_offset >= 0 && tag_offset < ROW;
  end

  tagged_sample_in_row :
  assert property (@(posedge clk) disable iff (unchecked)
      (tick && m_valid && tag_in_row) |-> (m_data[tag_offset*2*W+:2*W] == tag_value));

  tagged_sample_once_per_block :
  assert property (@(posedge clk) disable iff (unchecked)
      (tick && m_valid && rows % 8 == 0 && first_sample > tag && first_sample <= tag + HOP) |->
      (tag_rows == blocks_holding(
      tag
  )));

  valid_stays_high :
  assert property (@(posedge clk) disable iff (unchecked) (tick && started) |-> s_valid);

endmodule

bind dsc_cd_framer dsc_cd_framer_chk #(
    .P(P),
    .N(N),
    .W(W)
) u_dsc_cd_framer_chk (
    .clk    (clk),
    .rst    (rst),
    .tick   (tick),
    .s_valid(s_valid),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_row  (m_row),
    .m_data (m_data)
);
