`include "dsc_defs.vh"

module dsc_fft_twiddle #(
    parameter N       = 2048,
    parameter IN_W    = 15,
    parameter OUT_W   = 14,
    parameter INVERSE = 0
) (
    input                      clk,
    input  [              2:0] enable,
    input  [              2:0] s_seq,
    input  [ 2*(N/8)*IN_W-1:0] s_data,
    output [2*(N/8)*OUT_W-1:0] m_data
);

  `include "dsc_fft_twiddle.vh"

  localparam LANES = N / 8;
  localparam STEP = FFT_TWIDDLE_POINTS / N;
  localparam COEF_W = 12;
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
  wire [2:0] row = {s_seq[0], s_seq[1], s_seq[2]};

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
    if (enable[0]) begin
      data_reg <= s_data;
      coef_reg <= coef_next;
    end
  end

  // products, rounded half away from zero and saturated; the forward
  // transform multiplies by the conjugate of the table's coefficient
  reg [2*LANES*OUT_W-1:0] out_reg;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [2*OUT_W-1:0] product;

      dsc_cmul #(
          .A_W      (IN_W),
          .B_W      (COEF_W),
          .OUT_W    (OUT_W),
          .SHIFT    (FRAC),
          .ROUND    (`DSC_ROUND_HALF_AWAY),
          .LIMIT    (`DSC_LIMIT_FULL),
          .FORM     (`DSC_CMUL_FOUR),
          .CONJUGATE(INVERSE == 0)
      ) u_cmul (
          .clk      (clk),
          .tick     (enable[1]),
          .s_a      (data_reg[2*lane*IN_W+:2*IN_W]),
          .s_b      ({coef_reg[lane*2*COEF_W+:COEF_W], coef_reg[lane*2*COEF_W+COEF_W+:COEF_W]}),
          .m_product(product)
      );

      always @(posedge clk) begin
        if (enable[2]) out_reg[2*lane*OUT_W+:2*OUT_W] <= product;
      end
    end
  endgenerate

  assign m_data = out_reg;

endmodule
