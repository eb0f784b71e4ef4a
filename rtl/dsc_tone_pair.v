`include "dsc_defs.vh"

module dsc_tone_pair #(
    parameter A_W = 12
) (
    input                    clk,
    input                    tick,
    input  [    2*8*A_W-1:0] s_window,
    input  [            1:0] s_mask_wide,
    input  [            1:0] s_mask_narrow,
    output [8*(2*A_W+2)-1:0] m_wide,
    output [8*(2*A_W+2)-1:0] m_narrow
);

  localparam PROD_W = 2 * A_W;
  // the conjugate partner is widened by a bit, so -(-2048) stays exact
  localparam B_W = A_W + 1;
  localparam CMUL_W = A_W + B_W + 1;
  localparam PAIR_W = PROD_W + 2;
  localparam PARTS = 8;

  // products: entry e pairs a lower bin (x or y) with a partner (x or y)
  wire [2*4*3*CMUL_W-1:0] product_bus;
  reg  [             1:0] mask_wide_reg;
  reg  [             1:0] mask_narrow_reg;

  genvar i;
  genvar e;
  generate
    for (i = 0; i < 2; i = i + 1) begin : g_product
      for (e = 0; e < 4; e = e + 1) begin : g_entry
        localparam LOW = (e < 2) ? 0 : 1;
        localparam HIGH = (e % 2 == 0) ? 2 : 3;
        wire signed [A_W-1:0] z_re = s_window[(8*i+2*LOW)*A_W+:A_W];
        wire signed [A_W-1:0] z_im = s_window[(8*i+2*LOW+1)*A_W+:A_W];
        wire signed [A_W-1:0] w_re = s_window[(8*i+2*HIGH)*A_W+:A_W];
        wire signed [A_W-1:0] w_im = s_window[(8*i+2*HIGH+1)*A_W+:A_W];
        wire signed [B_W-1:0] conj_re = {w_re[A_W-1], w_re};
        wire signed [B_W-1:0] conj_im = -{w_im[A_W-1], w_im};
        wire signed [  A_W:0] z_sum = {z_re[A_W-1], z_re} + {z_im[A_W-1], z_im};
        wire signed [  B_W:0] conj_sum = {conj_re[B_W-1], conj_re} + {conj_im[B_W-1], conj_im};
        wire signed [  B_W:0] conj_diff = {conj_im[B_W-1], conj_im} - {conj_re[B_W-1], conj_re};

        dsc_cmul #(
            .A_W(A_W),
            .B_W(B_W)
        ) u_cmul (
            .clk      (clk),
            .tick     (tick),
            .s_a      ({z_sum, z_im, z_re}),
            .s_b      ({conj_sum, conj_diff, conj_re}),
            .m_product(product_bus[(i*4+e)*3*CMUL_W+:3*CMUL_W])
        );
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (tick) begin
      mask_wide_reg   <= s_mask_wide;
      mask_narrow_reg <= s_mask_narrow;
    end
  end

  // complex sums, masks and the sum of the two lanes
  reg [PARTS*PAIR_W-1:0] wide_reg;
  reg [PARTS*PAIR_W-1:0] narrow_reg;

  generate
    for (e = 0; e < PARTS; e = e + 1) begin : g_part
      localparam IMAG = e % 2;
      localparam ENTRY0 = e / 2;
      localparam ENTRY1 = 4 + e / 2;
      // real part k1 - k3, imaginary part k1 + k2
      wire signed [CMUL_W-1:0] k1_0 = product_bus[(3*ENTRY0)*CMUL_W+:CMUL_W];
      wire signed [CMUL_W-1:0] k2_0 = product_bus[(3*ENTRY0+1)*CMUL_W+:CMUL_W];
      wire signed [CMUL_W-1:0] k3_0 = product_bus[(3*ENTRY0+2)*CMUL_W+:CMUL_W];
      wire signed [CMUL_W-1:0] k1_1 = product_bus[(3*ENTRY1)*CMUL_W+:CMUL_W];
      wire signed [CMUL_W-1:0] k2_1 = product_bus[(3*ENTRY1+1)*CMUL_W+:CMUL_W];
      wire signed [CMUL_W-1:0] k3_1 = product_bus[(3*ENTRY1+2)*CMUL_W+:CMUL_W];
      wire signed [PAIR_W-1:0] v0 = (IMAG != 0) ? k1_0 + k2_0 : k1_0 - k3_0;
      wire signed [PAIR_W-1:0] v1 = (IMAG != 0) ? k1_1 + k2_1 : k1_1 - k3_1;
      wire signed [PAIR_W-1:0] v0_wide = mask_wide_reg[0] ? v0 : {PAIR_W{1'b0}};
      wire signed [PAIR_W-1:0] v1_wide = mask_wide_reg[1] ? v1 : {PAIR_W{1'b0}};
      wire signed [PAIR_W-1:0] v0_narrow = mask_narrow_reg[0] ? v0 : {PAIR_W{1'b0}};
      wire signed [PAIR_W-1:0] v1_narrow = mask_narrow_reg[1] ? v1 : {PAIR_W{1'b0}};

      always @(posedge clk) begin
        if (tick) begin
          wide_reg[e*PAIR_W+:PAIR_W]   <= v0_wide + v1_wide;
          narrow_reg[e*PAIR_W+:PAIR_W] <= v0_narrow + v1_narrow;
        end
      end
    end
  endgenerate

  assign m_wide   = wide_reg;
  assign m_narrow = narrow_reg;

endmodule
