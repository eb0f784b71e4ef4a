`include "dsc_defs.vh"

module dsc_fft #(
    parameter N     = 2048,
    parameter IN_W  = 10,
    parameter OUT_W = 14,
    parameter TAG_W = 4
) (
    input                      clk,
    input                      rst,
    input                      tick,
    input                      s_valid,
    input  [        TAG_W-1:0] s_tag,
    input  [ 2*(N/8)*IN_W-1:0] s_data,
    output                     m_valid,
    output [              2:0] m_row,
    output [        TAG_W-1:0] m_tag,
    output [2*(N/8)*OUT_W-1:0] m_data
);

  localparam LANES = N / 8;
  localparam DATA_W = IN_W + 4;
  localparam SIDE_W = TAG_W + 1;
  localparam ROW_SIDE_W = TAG_W;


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

  // one fraction bit
  integer k;
  reg [2*LANES*(IN_W+1)-1:0] doubled;

  always @* begin
    for (k = 0; k < 2 * LANES; k = k + 1)
    doubled[k*(IN_W+1)+:IN_W+1] = {s_data[k*IN_W+:IN_W], 1'b0};
  end

  // column transform
  wire                        sdf4_valid;
  wire [                 2:0] sdf4_seq;
  wire [          SIDE_W-1:0] sdf4_side;
  wire [2*LANES*(IN_W+2)-1:0] sdf4_data;
  wire                        w8_valid;
  wire [                 2:0] w8_seq;
  wire [          SIDE_W-1:0] w8_side;
  wire [2*LANES*(IN_W+3)-1:0] w8_data;
  wire                        sdf2_valid;
  wire [                 2:0] sdf2_seq;
  wire [          SIDE_W-1:0] sdf2_side;
  wire [2*LANES*(IN_W+4)-1:0] sdf2_data;
  wire                        sdf1_valid;
  wire [                 2:0] sdf1_seq;
  wire [          SIDE_W-1:0] sdf1_side;
  wire [2*LANES*(IN_W+5)-1:0] sdf1_data;

  dsc_fft_sdf #(
      .LANES (LANES),
      .DELAY (4),
      .IN_W  (IN_W + 1),
      .OUT_W (IN_W + 2),
      .ROTATE(0),
      .SIDE_W(SIDE_W)
  ) u_sdf4 (
      .clk    (clk),
      .rst    (rst),
      .tick   (tick),
      .s_valid(s_valid),
      .s_seq  (count),
      .s_side ({emit_tag, primed}),
      .s_data (doubled),
      .m_valid(sdf4_valid),
      .m_seq  (sdf4_seq),
      .m_side (sdf4_side),
      .m_data (sdf4_data)
  );

  dsc_fft_w8 #(
      .LANES  (LANES),
      .IN_W   (IN_W + 2),
      .OUT_W  (IN_W + 3),
      .INVERSE(0),
      .SIDE_W (SIDE_W)
  ) u_w8 (
      .clk    (clk),
      .rst    (rst),
      .tick   (tick),
      .s_valid(sdf4_valid),
      .s_seq  (sdf4_seq),
      .s_side (sdf4_side),
      .s_data (sdf4_data),
      .m_valid(w8_valid),
      .m_seq  (w8_seq),
      .m_side (w8_side),
      .m_data (w8_data)
  );

  dsc_fft_sdf #(
      .LANES (LANES),
      .DELAY (2),
      .IN_W  (IN_W + 3),
      .OUT_W (IN_W + 4),
      .ROTATE(0),
      .SIDE_W(SIDE_W)
  ) u_sdf2 (
      .clk    (clk),
      .rst    (rst),
      .tick   (tick),
      .s_valid(w8_valid),
      .s_seq  (w8_seq),
      .s_side (w8_side),
      .s_data (w8_data),
      .m_valid(sdf2_valid),
      .m_seq  (sdf2_seq),
      .m_side (sdf2_side),
      .m_data (sdf2_data)
  );

  dsc_fft_sdf #(
      .LANES (LANES),
      .DELAY (1),
      .IN_W  (IN_W + 4),
      .OUT_W (IN_W + 5),
      .ROTATE(1),
      .SIDE_W(SIDE_W)
  ) u_sdf1 (
      .clk    (clk),
      .rst    (rst),
      .tick   (tick),
      .s_valid(sdf2_valid),
      .s_seq  (sdf2_seq),
      .s_side (sdf2_side),
      .s_data (sdf2_data),
      .m_valid(sdf1_valid),
      .m_seq  (sdf1_seq),
      .m_side (sdf1_side),
      .m_data (sdf1_data)
  );

  // general twiddle, only for rows of blocks that started after reset
  wire                      twiddle_valid;
  wire [               2:0] twiddle_seq;
  wire [    ROW_SIDE_W-1:0] twiddle_side;
  wire [2*LANES*DATA_W-1:0] twiddle_data;

  dsc_fft_twiddle #(
      .N      (N),
      .IN_W   (IN_W + 5),
      .OUT_W  (DATA_W),
      .INVERSE(0),
      .SIDE_W (ROW_SIDE_W)
  ) u_twiddle (
      .clk    (clk),
      .rst    (rst),
      .tick   (tick),
      .s_valid(sdf1_valid & sdf1_side[0]),
      .s_seq  (sdf1_seq),
      .s_side (sdf1_side[SIDE_W-1:1]),
      .s_data (sdf1_data),
      .m_valid(twiddle_valid),
      .m_seq  (twiddle_seq),
      .m_side (twiddle_side),
      .m_data (twiddle_data)
  );

  // row transform
  wire [           2:0] row_seq;
  wire [ROW_SIDE_W-1:0] row_side;

  dsc_fft_row #(
      .LANES  (LANES),
      .INVERSE(0),
      .DATA_W (DATA_W),
      .OUT_W  (OUT_W),
      .SIDE_W (ROW_SIDE_W)
  ) u_row (
      .clk    (clk),
      .rst    (rst),
      .tick   (tick),
      .s_valid(twiddle_valid),
      .s_seq  (twiddle_seq),
      .s_side (twiddle_side),
      .s_data (twiddle_data),
      .m_valid(m_valid),
      .m_seq  (row_seq),
      .m_side (row_side),
      .m_data (m_data)
  );

  assign m_row = {row_seq[0], row_seq[1], row_seq[2]};
  assign m_tag = row_side;

endmodule
