`include "dsc_defs.vh"

module dsc_fft_row_stage #(
    parameter LANES   = 256,
    parameter RADIX   = 4,
    parameter GROUP   = 256,
    parameter SHIFT   = 1,
    parameter INVERSE = 0,
    parameter IN_W    = 14,
    parameter OUT_W   = 14
) (
    input                                   clk,
    input  [(GROUP == RADIX ? 2 : 3) - 1:0] enable,
    input  [              2*LANES*IN_W-1:0] s_data,
    output [             2*LANES*OUT_W-1:0] m_data
);

  `include "dsc_fft_twiddle.vh"

  localparam QUARTER = GROUP / RADIX;
  localparam STEP = FFT_TWIDDLE_POINTS / GROUP;
  localparam BF_W = IN_W + $clog2(RADIX);
  localparam LAST = (GROUP == RADIX);
  localparam COEF_W = 12;

  // twiddle W_GROUP^(p*m) of element g*GROUP + m*QUARTER + p
  function [LANES*2*COEF_W-1:0] stage_coefficients;
    input integer step;
    integer e;
    integer t;
    begin
      for (e = 0; e < LANES; e = e + 1) begin
        t = ((e % QUARTER) * ((e % GROUP) / QUARTER) * step) % FFT_TWIDDLE_POINTS;
        stage_coefficients[e*2*COEF_W+:2*COEF_W] = FFT_TWIDDLE[t*2*COEF_W+:2*COEF_W];
      end
    end
  endfunction

  localparam [LANES*2*COEF_W-1:0] COEFFICIENTS = stage_coefficients(STEP);

  integer f;
  integer base;

  // component of a row, sign-extended to the butterfly width
  function signed [BF_W-1:0] element;
    input [2*LANES*IN_W-1:0] row;
    input integer index;
    begin
      element = {{(BF_W - IN_W) {row[index*IN_W+IN_W-1]}}, row[index*IN_W+:IN_W]};
    end
  endfunction

  // butterflies, element g*GROUP + q*QUARTER + p in, g*GROUP + m*QUARTER + p out
  reg signed [        BF_W-1:0] a0_re;
  reg signed [        BF_W-1:0] a0_im;
  reg signed [        BF_W-1:0] a1_re;
  reg signed [        BF_W-1:0] a1_im;
  reg signed [        BF_W-1:0] a2_re;
  reg signed [        BF_W-1:0] a2_im;
  reg signed [        BF_W-1:0] a3_re;
  reg signed [        BF_W-1:0] a3_im;
  reg signed [        BF_W-1:0] t0_re;
  reg signed [        BF_W-1:0] t0_im;
  reg signed [        BF_W-1:0] t1_re;
  reg signed [        BF_W-1:0] t1_im;
  reg signed [        BF_W-1:0] t2_re;
  reg signed [        BF_W-1:0] t2_im;
  reg signed [        BF_W-1:0] t3_re;
  reg signed [        BF_W-1:0] t3_im;
  reg        [2*LANES*BF_W-1:0] bf_next;
  reg        [2*LANES*BF_W-1:0] bf_reg;

  always @* begin
    bf_next = {2 * LANES * BF_W{1'b0}};
    for (f = 0; f < LANES / RADIX; f = f + 1) begin
      base  = (f / QUARTER) * GROUP + (f % QUARTER);
      a0_re = element(s_data, 2 * base);
      a0_im = element(s_data, 2 * base + 1);
      a1_re = element(s_data, 2 * (base + QUARTER));
      a1_im = element(s_data, 2 * (base + QUARTER) + 1);
      a2_re = (RADIX == 4) ? element(s_data, 2 * (base + 2 * QUARTER)) : {BF_W{1'b0}};
      a2_im = (RADIX == 4) ? element(s_data, 2 * (base + 2 * QUARTER) + 1) : {BF_W{1'b0}};
      a3_re = (RADIX == 4) ? element(s_data, 2 * (base + 3 * QUARTER)) : {BF_W{1'b0}};
      a3_im = (RADIX == 4) ? element(s_data, 2 * (base + 3 * QUARTER) + 1) : {BF_W{1'b0}};
      if (RADIX == 2) begin
        bf_next[2*base*BF_W+:BF_W]               = a0_re + a1_re;
        bf_next[(2*base+1)*BF_W+:BF_W]           = a0_im + a1_im;
        bf_next[2*(base+QUARTER)*BF_W+:BF_W]     = a0_re - a1_re;
        bf_next[(2*(base+QUARTER)+1)*BF_W+:BF_W] = a0_im - a1_im;
      end else begin
        t0_re                                      = a0_re + a2_re;
        t0_im                                      = a0_im + a2_im;
        t1_re                                      = a1_re + a3_re;
        t1_im                                      = a1_im + a3_im;
        t2_re                                      = a0_re - a2_re;
        t2_im                                      = a0_im - a2_im;
        t3_re                                      = a1_re - a3_re;
        t3_im                                      = a1_im - a3_im;
        bf_next[2*base*BF_W+:BF_W]                 = t0_re + t1_re;
        bf_next[(2*base+1)*BF_W+:BF_W]             = t0_im + t1_im;
        bf_next[2*(base+2*QUARTER)*BF_W+:BF_W]     = t0_re - t1_re;
        bf_next[(2*(base+2*QUARTER)+1)*BF_W+:BF_W] = t0_im - t1_im;

        // t2 - j t3 goes to m = 1 in the forward and to m = 3 in the inverse
        if (INVERSE == 0) begin
          bf_next[2*(base+QUARTER)*BF_W+:BF_W]       = t2_re + t3_im;
          bf_next[(2*(base+QUARTER)+1)*BF_W+:BF_W]   = t2_im - t3_re;
          bf_next[2*(base+3*QUARTER)*BF_W+:BF_W]     = t2_re - t3_im;
          bf_next[(2*(base+3*QUARTER)+1)*BF_W+:BF_W] = t2_im + t3_re;
        end else begin
          bf_next[2*(base+3*QUARTER)*BF_W+:BF_W]     = t2_re + t3_im;
          bf_next[(2*(base+3*QUARTER)+1)*BF_W+:BF_W] = t2_im - t3_re;
          bf_next[2*(base+QUARTER)*BF_W+:BF_W]       = t2_re - t3_im;
          bf_next[(2*(base+QUARTER)+1)*BF_W+:BF_W]   = t2_im + t3_re;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (enable[0]) bf_reg <= bf_next;
  end

  // twiddle, round and saturate
  wire [2*LANES*OUT_W-1:0] out_next;
  reg  [2*LANES*OUT_W-1:0] out_reg;

  generate
    if (LAST) begin : g_shift
      dsc_fft_round #(
          .COUNT   (2 * LANES),
          .IN_W    (BF_W),
          .SHIFT   (SHIFT),
          .OUT_W   (OUT_W),
          .SUBTRACT(0)
      ) u_round (
          .addend_a(bf_reg),
          .addend_b({(2 * LANES) {{BF_W{1'b0}}}}),
          .result  (out_next)
      );

      always @(posedge clk) begin
        if (enable[1]) out_reg <= out_next;
      end
    end else begin : g_twiddle
      genvar lane;

      // constant products, rounded half away from zero and saturated; the
      // forward transform multiplies by the conjugate of the table's coefficient
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        localparam COSINE_LSB = lane * 2 * COEF_W + COEF_W;
        localparam SINE_LSB = lane * 2 * COEF_W;
        localparam [COEF_W-1:0] COSINE = COEFFICIENTS[COSINE_LSB+:COEF_W];
        localparam [COEF_W-1:0] SINE = COEFFICIENTS[SINE_LSB+:COEF_W];

        dsc_cmul #(
            .A_W      (BF_W),
            .B_W      (COEF_W),
            .OUT_W    (OUT_W),
            .SHIFT    (FFT_TWIDDLE_FRAC + SHIFT),
            .ROUND    (`DSC_ROUND_HALF_AWAY),
            .LIMIT    (`DSC_LIMIT_FULL),
            .FORM     (`DSC_CMUL_FOUR),
            .CONJUGATE(INVERSE == 0),
            .B_CONST  (1),
            .B_VALUE  ({SINE, COSINE})
        ) u_cmul (
            .clk      (clk),
            .tick     (enable[1]),
            .s_a      (bf_reg[2*lane*BF_W+:2*BF_W]),
            .s_b      ({2 * COEF_W{1'b0}}),
            .m_product(out_next[2*lane*OUT_W+:2*OUT_W])
        );
      end

      always @(posedge clk) begin
        if (enable[2]) out_reg <= out_next;
      end
    end
  endgenerate

  assign m_data = out_reg;

endmodule
