module dsc_fft_chk #(
    parameter N       = 2048,
    parameter OUT_W   = 14,
    parameter TAG_W   = 4,
    parameter INVERSE = 0
) (
    input                     clk,
    input                     rst,
    input                     tick,
    input                     s_valid,
    input [        TAG_W-1:0] s_tag,
    input                     m_valid,
    input [              2:0] m_row,
    input [        TAG_W-1:0] m_tag,
    input [2*(N/8)*OUT_W-1:0] m_data
);

  localparam STAGES = ($clog2(N / 8) + 1) / 2;
  // the inverse rounds once more on the way out
  localparam LATENCY = 3 * (STAGES - 1) + 2 + 8 + INVERSE;

  // expected release: input row i releases emission (i - 7) mod 8, LATENCY ticks later
  logic [2:0] count;
  logic primed;
  logic [TAG_W-1:0] tag_current;
  logic [TAG_W-1:0] tag_previous;
  logic [LATENCY-1:0] expect_valid;
  logic [2:0] expect_position[LATENCY];
  logic [TAG_W-1:0] expect_tag[LATENCY];

  // the unit reset can hold random state for the first edges after power-up
  reg reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  wire release_now = s_valid && (primed || count == 3'd7);
  wire [TAG_W-1:0] release_tag = (count == 3'd0 || count == 3'd7) ? tag_current : tag_previous;
  wire [2:0] last_position = expect_position[LATENCY-1];

  always_ff @(posedge clk) begin
    if (rst) begin
      count <= '0;
      primed <= 1'b0;
      expect_valid <= '0;
    end else if (tick) begin
      expect_valid <= {expect_valid[LATENCY-2:0], release_now};
      if (s_valid) begin
        count <= count + 3'd1;
        if (count == 3'd7) primed <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tick) begin
      if (s_valid && count == 3'd0) begin
        tag_current  <= s_tag;
        tag_previous <= tag_current;
      end
      expect_position[0] <= count + 3'd1;
      expect_tag[0] <= release_tag;
      for (int k = 1; k < LATENCY; k++) begin
        expect_position[k] <= expect_position[k-1];
        expect_tag[k] <= expect_tag[k-1];
      end
    end
  end

  // release timing and order
  output_valid_on_time :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) m_valid == expect_valid[LATENCY-1]);

  // the forward transform emits rows bit-reversed, the inverse in natural order
  wire [2:0] expect_row = INVERSE ? last_position : {last_position[0], last_position[1], last_position[2]};

  output_row_order :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) m_valid |-> m_row == expect_row);

  output_tag_of_block :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) m_valid |-> m_tag == expect_tag[LATENCY-1]);

  // outputs move only on ticks
  output_holds_between_ticks :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !tick |=> $stable(
      m_valid
  ) && $stable(
      m_row
  ) && $stable(
      m_tag
  ) && $stable(
      m_data
  ));

endmodule

bind dsc_fft dsc_fft_chk #(
    .N      (N),
    .OUT_W  (OUT_W),
    .TAG_W  (TAG_W),
    .INVERSE(INVERSE)
) u_dsc_fft_chk (
    .clk    (clk),
    .rst    (rst),
    .tick   (tick),
    .s_valid(s_valid),
    .s_tag  (s_tag),
    .m_valid(m_valid),
    .m_row  (m_row),
    .m_tag  (m_tag),
    .m_data (m_data)
);
