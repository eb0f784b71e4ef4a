`include "dsc_defs.vh"

module dsc_ifft #(
    parameter N     = 2048,
    parameter IN_W  = 14,
    parameter OUT_W = 10,
    parameter TAG_W = 4
) (
    input                          clk,
    input                          rst,
    input                          tick,
    input                          s_valid,
    input      [        TAG_W-1:0] s_tag,
    input      [ 2*(N/8)*IN_W-1:0] s_data,
    output reg                     m_valid,
    output reg [              2:0] m_row,
    output reg [        TAG_W-1:0] m_tag,
    output     [2*(N/8)*OUT_W-1:0] m_data
);

  localparam LANES = N / 8;
  localparam DATA_W = IN_W;
  localparam SIDE_W = TAG_W + 1;
  localparam COL_W = IN_W + 4;
  localparam OUT_SHIFT = 4;


  // row count and block tag
  wire [      2:0] count;
  wire             primed;
  wire [TAG_W-1:0] emit_tag;

  dsc_fft_seq #(
      .TAG_W(TAG_W)
  ) u_seq (
      .clk     (clk),
      .rst     (rst),
      .tick    (tick),
      .s_valid (s_valid),
      .s_tag   (s_tag),
      .m_seq   (count),
      .m_primed(primed),
      .m_tag   (emit_tag)
  );

  // row transform
  wire                      row_valid;
  wire [               2:0] row_seq;
  wire [        SIDE_W-1:0] row_side;
  wire [2*LANES*DATA_W-1:0] row_data;

  dsc_fft_row #(
      .LANES  (LANES),
      .INVERSE(1),
      .DATA_W (DATA_W),
      .OUT_W  (DATA_W),
      .SIDE_W (SIDE_W)
  ) u_row (
      .clk    (clk),
      .rst    (rst),
      .tick   (tick),
      .s_valid(s_valid),
      .s_seq  (count),
      .s_side ({emit_tag, primed}),
      .s_data (s_data),
      .m_valid(row_valid),
      .m_seq  (row_seq),
      .m_side (row_side),
      .m_data (row_data)
  );

  // general twiddle
  wire                      twiddle_valid;
  wire [               2:0] twiddle_seq;
  wire [        SIDE_W-1:0] twiddle_side;
  wire [2*LANES*DATA_W-1:0] twiddle_data;

  dsc_fft_twiddle #(
      .N      (N),
      .IN_W   (DATA_W),
      .OUT_W  (DATA_W),
      .INVERSE(1),
      .SIDE_W (SIDE_W)
  ) u_twiddle (
      .clk    (clk),
      .rst    (rst),
      .tick   (tick),
      .s_valid(row_valid),
      .s_seq  (row_seq),
      .s_side (row_side),
      .s_data (row_data),
      .m_valid(twiddle_valid),
      .m_seq  (twiddle_seq),
      .m_side (twiddle_side),
      .m_data (twiddle_data)
  );

  // column transform
  wire                          sdf1_valid;
  wire [                   2:0] sdf1_seq;
  wire [            SIDE_W-1:0] sdf1_side;
  wire [2*LANES*(DATA_W+1)-1:0] sdf1_data;
  wire                          sdf2_valid;
  wire [                   2:0] sdf2_seq;
  wire [            SIDE_W-1:0] sdf2_side;
  wire [2*LANES*(DATA_W+2)-1:0] sdf2_data;
  wire                          w8_valid;
  wire [                   2:0] w8_seq;
  wire [            SIDE_W-1:0] w8_side;
  wire [2*LANES*(DATA_W+3)-1:0] w8_data;
  wire                          sdf4_valid;
  wire [                   2:0] sdf4_seq;
  wire [            SIDE_W-1:0] sdf4_side;
  wire [     2*LANES*COL_W-1:0] sdf4_data;

  dsc_fft_sdf #(
      .LANES (LANES),
      .DELAY (1),
      .IN_W  (DATA_W),
      .OUT_W (DATA_W + 1),
      .ROTATE(0),
      .SIDE_W(SIDE_W)
  ) u_sdf1 (
      .clk    (clk),
      .rst    (rst),
      .tick   (tick),
      .s_valid(twiddle_valid),
      .s_seq  (twiddle_seq),
      .s_side (twiddle_side),
      .s_data (twiddle_data),
      .m_valid(sdf1_valid),
      .m_seq  (sdf1_seq),
      .m_side (sdf1_side),
      .m_data (sdf1_data)
  );

  dsc_fft_sdf #(
      .LANES (LANES),
      .DELAY (2),
      .IN_W  (DATA_W + 1),
      .OUT_W (DATA_W + 2),
      .ROTATE(2),
      .SIDE_W(SIDE_W)
  ) u_sdf2 (
      .clk    (clk),
      .rst    (rst),
      .tick   (tick),
      .s_valid(sdf1_valid),
      .s_seq  (sdf1_seq),
      .s_side (sdf1_side),
      .s_data (sdf1_data),
      .m_valid(sdf2_valid),
      .m_seq  (sdf2_seq),
      .m_side (sdf2_side),
      .m_data (sdf2_data)
  );

  dsc_fft_w8 #(
      .LANES  (LANES),
      .IN_W   (DATA_W + 2),
      .OUT_W  (DATA_W + 3),
      .INVERSE(1),
      .SIDE_W (SIDE_W)
  ) u_w8 (
      .clk    (clk),
      .rst    (rst),
      .tick   (tick),
      .s_valid(sdf2_valid),
      .s_seq  (sdf2_seq),
      .s_side (sdf2_side),
      .s_data (sdf2_data),
      .m_valid(w8_valid),
      .m_seq  (w8_seq),
      .m_side (w8_side),
      .m_data (w8_data)
  );

  dsc_fft_sdf #(
      .LANES (LANES),
      .DELAY (4),
      .IN_W  (DATA_W + 3),
      .OUT_W (COL_W),
      .ROTATE(0),
      .SIDE_W(SIDE_W)
  ) u_sdf4 (
      .clk    (clk),
      .rst    (rst),
      .tick   (tick),
      .s_valid(w8_valid),
      .s_seq  (w8_seq),
      .s_side (w8_side),
      .s_data (w8_data),
      .m_valid(sdf4_valid),
      .m_seq  (sdf4_seq),
      .m_side (sdf4_side),
      .m_data (sdf4_data)
  );

  // output scaling, only rows of blocks that started after reset
  wire out_load = tick & sdf4_valid & sdf4_side[0];

  always @(posedge clk) begin
    if (rst) m_valid <= 1'b0;
    else if (tick) m_valid <= sdf4_valid & sdf4_side[0];
  end

  always @(posedge clk) begin
    if (out_load) begin
      m_row <= sdf4_seq;
      m_tag <= sdf4_side[SIDE_W-1:1];
    end
  end

  wire [2*LANES*OUT_W-1:0] scaled;
  reg  [2*LANES*OUT_W-1:0] out_reg;

  dsc_fft_round #(
      .COUNT   (2 * LANES),
      .IN_W    (COL_W),
      .SHIFT   (OUT_SHIFT),
      .OUT_W   (OUT_W),
      .SUBTRACT(0)
  ) u_round (
      .addend_a(sdf4_data),
      .addend_b({(2 * LANES) {{COL_W{1'b0}}}}),
      .result  (scaled)
  );

  always @(posedge clk) begin
    if (out_load) out_reg <= scaled;
  end

  assign m_data = out_reg;

endmodule
