module dsc_fft_seq #(
    parameter TAG_W = 4
) (
    input              clk,
    input              rst,
    input              tick,
    input              s_valid,
    input  [TAG_W-1:0] s_tag,
    output [      2:0] m_seq,
    output             m_primed,
    output [TAG_W-1:0] m_tag
);

  reg  [      2:0] count_reg;
  reg              primed_reg;
  reg  [TAG_W-1:0] tag_reg;
  reg  [TAG_W-1:0] tag_prev_reg;

  wire             load = tick & s_valid;

  always @(posedge clk) begin
    if (rst) begin
      count_reg  <= 3'd0;
      primed_reg <= 1'b0;
    end else if (load) begin
      count_reg <= count_reg + 3'd1;
      if (count_reg == 3'd7) primed_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      tag_reg      <= {TAG_W{1'b0}};
      tag_prev_reg <= {TAG_W{1'b0}};
    end else if (load && count_reg == 3'd0) begin
      tag_reg      <= s_tag;
      tag_prev_reg <= tag_reg;
    end
  end

  assign m_seq    = count_reg;
  assign m_primed = primed_reg | (count_reg == 3'd7);

  // input row i releases row (i - 7) mod 8, of the current block only for row 7
  assign m_tag    = (count_reg == 3'd0 || count_reg == 3'd7) ? tag_reg : tag_prev_reg;

endmodule
