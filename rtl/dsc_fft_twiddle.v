`include "dsc_defs.vh"

module dsc_fft_twiddle #(
    parameter N       = 2048,
    parameter IN_W    = 15,
    parameter OUT_W   = 14,
    parameter INVERSE = 0,
    parameter SIDE_W  = 1
) (
    input                          clk,
    input                          rst,
    input                          tick,
    input                          s_valid,
    input      [              2:0] s_seq,
    input      [       SIDE_W-1:0] s_side,
    input      [ 2*(N/8)*IN_W-1:0] s_data,
    output reg                     m_valid,
    output reg [              2:0] m_seq,
    output reg [       SIDE_W-1:0] m_side,
    output reg [2*(N/8)*OUT_W-1:0] m_data
);

  `include "dsc_fft_twiddle.vh"

  localparam LANES = N / 8;
  localparam STEP = FFT_TWIDDLE_POINTS / N;
  localparam COEF_W = 12;
  localparam PROD_W = IN_W + COEF_W;
  localparam FRAC = FFT_TWIDDLE_FRAC;

  integer i;

  // coefficient of lane n2 and row k1 at entry 8 * n2 + k1
  function [8*LANES*2*COEF_W-1:0] lane_coefficients;
    input integer step;
    integer lane;
    integer k1;
    integer t;
    begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        for (k1 = 0; k1 < 8; k1 = k1 + 1) begin
          t = (lane * k1 * step) % FFT_TWIDDLE_POINTS;
          lane_coefficients[(8*lane+k1)*2*COEF_W+:2*COEF_W] = FFT_TWIDDLE[t*2*COEF_W+:2*COEF_W];
        end
      end
    end
  endfunction

  localparam [8*LANES*2*COEF_W-1:0] COEFFICIENTS = lane_coefficients(STEP);

  // the row of an element at emission position j is k1 = bitrev(j)
  wire [       2:0] row = {s_seq[0], s_seq[1], s_seq[2]};

  // sideband
  reg               valid_a_reg;
  reg               valid_b_reg;
  reg  [       2:0] seq_a_reg;
  reg  [       2:0] seq_b_reg;
  reg  [SIDE_W-1:0] side_a_reg;
  reg  [SIDE_W-1:0] side_b_reg;

  always @(posedge clk) begin
    if (rst) begin
      valid_a_reg <= 1'b0;
      valid_b_reg <= 1'b0;
      m_valid     <= 1'b0;
    end else if (tick) begin
      valid_a_reg <= s_valid;
      valid_b_reg <= valid_a_reg;
      m_valid     <= valid_b_reg;
    end
  end

  always @(posedge clk) begin
    if (tick && s_valid) begin
      seq_a_reg  <= s_seq;
      side_a_reg <= s_side;
    end
    if (tick && valid_a_reg) begin
      seq_b_reg  <= seq_a_reg;
      side_b_reg <= side_a_reg;
    end
    if (tick && valid_b_reg) begin
      m_seq  <= seq_b_reg;
      m_side <= side_b_reg;
    end
  end

  // coefficient select
  reg [2*LANES*IN_W-1:0] data_reg;
  reg [2*LANES*COEF_W-1:0] coef_next;
  reg [2*LANES*COEF_W-1:0] coef_reg;

  integer row_index;

  always @* begin
    row_index = {29'd0, row};
    for (i = 0; i < LANES; i = i + 1)
    coef_next[i*2*COEF_W+:2*COEF_W] = COEFFICIENTS[(8*i+row_index)*2*COEF_W+:2*COEF_W];
  end

  always @(posedge clk) begin
    if (tick && s_valid) begin
      data_reg <= s_data;
      coef_reg <= coef_next;
    end
  end

  // products
  reg signed [        IN_W-1:0] in_re;
  reg signed [        IN_W-1:0] in_im;
  reg signed [      COEF_W-1:0] cosine;
  reg signed [      COEF_W-1:0] sine;
  reg        [LANES*PROD_W-1:0] re_cos_next;
  reg        [LANES*PROD_W-1:0] re_sin_next;
  reg        [LANES*PROD_W-1:0] im_cos_next;
  reg        [LANES*PROD_W-1:0] im_sin_next;
  reg        [LANES*PROD_W-1:0] re_cos_reg;
  reg        [LANES*PROD_W-1:0] re_sin_reg;
  reg        [LANES*PROD_W-1:0] im_cos_reg;
  reg        [LANES*PROD_W-1:0] im_sin_reg;

  always @* begin
    for (i = 0; i < LANES; i = i + 1) begin
      in_re = data_reg[2*i*IN_W+:IN_W];
      in_im = data_reg[(2*i+1)*IN_W+:IN_W];
      cosine = coef_reg[i*2*COEF_W+COEF_W+:COEF_W];
      sine = coef_reg[i*2*COEF_W+:COEF_W];
      re_cos_next[i*PROD_W+:PROD_W] = in_re * cosine;
      re_sin_next[i*PROD_W+:PROD_W] = in_re * sine;
      im_cos_next[i*PROD_W+:PROD_W] = in_im * cosine;
      im_sin_next[i*PROD_W+:PROD_W] = in_im * sine;
    end
  end

  always @(posedge clk) begin
    if (tick && valid_a_reg) begin
      re_cos_reg <= re_cos_next;
      re_sin_reg <= re_sin_next;
      im_cos_reg <= im_cos_next;
      im_sin_reg <= im_sin_next;
    end
  end

  // sum, round, saturate
  wire [LANES*OUT_W-1:0] out_re;
  wire [LANES*OUT_W-1:0] out_im;
  reg  [LANES*OUT_W-1:0] out_re_reg;
  reg  [LANES*OUT_W-1:0] out_im_reg;

  dsc_fft_round #(
      .COUNT   (LANES),
      .IN_W    (PROD_W),
      .SHIFT   (FRAC),
      .OUT_W   (OUT_W),
      .SUBTRACT(INVERSE != 0)
  ) u_round_re (
      .addend_a(re_cos_reg),
      .addend_b(im_sin_reg),
      .result  (out_re)
  );

  dsc_fft_round #(
      .COUNT   (LANES),
      .IN_W    (PROD_W),
      .SHIFT   (FRAC),
      .OUT_W   (OUT_W),
      .SUBTRACT(INVERSE == 0)
  ) u_round_im (
      .addend_a(im_cos_reg),
      .addend_b(re_sin_reg),
      .result  (out_im)
  );

  always @(posedge clk) begin
    if (tick && valid_b_reg) begin
      out_re_reg <= out_re;
      out_im_reg <= out_im;
    end
  end

  always @* begin
    for (i = 0; i < LANES; i = i + 1) begin
      m_data[2*i*OUT_W+:OUT_W]     = out_re_reg[i*OUT_W+:OUT_W];
      m_data[(2*i+1)*OUT_W+:OUT_W] = out_im_reg[i*OUT_W+:OUT_W];
    end
  end

endmodule
