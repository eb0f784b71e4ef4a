module dsc_fft_stage #(
    parameter N       = 2048,
    parameter KIND    = 0,
    parameter IN_W    = 11,
    parameter OUT_W   = 12,
    parameter INVERSE = 0,
    parameter SIDE_W  = 1
) (
    input                      clk,
    input                      rst,
    input                      tick,
    input                      s_valid,
    input  [              2:0] s_seq,
    input  [       SIDE_W-1:0] s_side,
    input  [ 2*(N/8)*IN_W-1:0] s_data,
    output                     m_valid,
    output [              2:0] m_seq,
    output [       SIDE_W-1:0] m_side,
    output [2*(N/8)*OUT_W-1:0] m_data
);

  localparam LANES = N / 8;

  // stage kinds in forward order: SDF with delay 4, W8 (1), SDF 2, SDF 1, twiddle, row
  localparam STAGE_SDF4 = 0;
  localparam STAGE_SDF2 = 2;
  localparam STAGE_SDF1 = 3;
  localparam STAGE_TWIDDLE = 4;
  localparam STAGE_ROW = 5;

  // register columns a row passes through; each row transform stage has three, the last two
  localparam ROW_STAGES = ($clog2(LANES) + 1) / 2;
  localparam DEPTH = (KIND == STAGE_ROW) ? 3 * ROW_STAGES - 1 : (KIND == STAGE_TWIDDLE) ? 3 : 2;

  generate
    if (KIND == STAGE_SDF4 || KIND == STAGE_SDF2 || KIND == STAGE_SDF1) begin : g_sdf
      // -j ahead of the last forward butterfly, +j ahead of the second inverse one
      localparam DELAY = (KIND == STAGE_SDF4) ? 4 : (KIND == STAGE_SDF2) ? 2 : 1;
      localparam ROTATE = INVERSE ? ((KIND == STAGE_SDF2) ? 2 : 0) : ((KIND == STAGE_SDF1) ? 1 : 0);

      dsc_fft_sdf #(
          .LANES (LANES),
          .DELAY (DELAY),
          .IN_W  (IN_W),
          .OUT_W (OUT_W),
          .ROTATE(ROTATE),
          .SIDE_W(SIDE_W)
      ) u_sdf (
          .clk    (clk),
          .rst    (rst),
          .tick   (tick),
          .s_valid(s_valid),
          .s_seq  (s_seq),
          .s_side (s_side),
          .s_data (s_data),
          .m_valid(m_valid),
          .m_seq  (m_seq),
          .m_side (m_side),
          .m_data (m_data)
      );
    end else begin : g_pipe
      wire [DEPTH-1:0] valid;

      dsc_fft_side #(
          .DEPTH (DEPTH),
          .SIDE_W(SIDE_W)
      ) u_side (
          .clk    (clk),
          .rst    (rst),
          .tick   (tick),
          .s_valid(s_valid),
          .s_seq  (s_seq),
          .s_side (s_side),
          .m_valid(valid),
          .m_seq  (m_seq),
          .m_side (m_side)
      );

      // column d loads on the ticks that bring it a row
      wire [DEPTH-1:0] enable = {DEPTH{tick}} & {valid[DEPTH-2:0], s_valid};

      assign m_valid = valid[DEPTH-1];

      if (KIND == STAGE_ROW) begin : g_row
        dsc_fft_row #(
            .LANES  (LANES),
            .INVERSE(INVERSE),
            .DATA_W (IN_W),
            .OUT_W  (OUT_W)
        ) u_row (
            .clk   (clk),
            .enable(enable),
            .s_data(s_data),
            .m_data(m_data)
        );
      end else if (KIND == STAGE_TWIDDLE) begin : g_twiddle
        dsc_fft_twiddle #(
            .N      (N),
            .IN_W   (IN_W),
            .OUT_W  (OUT_W),
            .INVERSE(INVERSE)
        ) u_twiddle (
            .clk   (clk),
            .enable(enable),
            .s_seq (s_seq),
            .s_data(s_data),
            .m_data(m_data)
        );
      end else begin : g_w8
        dsc_fft_w8 #(
            .LANES  (LANES),
            .IN_W   (IN_W),
            .OUT_W  (OUT_W),
            .INVERSE(INVERSE)
        ) u_w8 (
            .clk   (clk),
            .enable(enable),
            .s_seq (s_seq),
            .s_data(s_data),
            .m_data(m_data)
        );
      end
    end
  endgenerate

endmodule
