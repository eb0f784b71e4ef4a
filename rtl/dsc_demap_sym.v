`include "dsc_defs.vh"

module dsc_demap_sym (
    input                         clk,
    input                         tick,
    input  signed [`DSC_EQ_W-1:0] s_re,
    input  signed [`DSC_EQ_W-1:0] s_im,
    input  signed [`DSC_EQ_W-1:0] s_prev_re,
    input  signed [`DSC_EQ_W-1:0] s_prev_im,
    input                         s_format,
    input                         s_diff,
    input         [          8:0] s_level,
    input         [         11:0] s_scale,
    input                         s_load,
    output        [         19:0] m_llr
);

  localparam EW = `DSC_EQ_W;
  localparam PROD_W = 2 * EW;
  localparam D_W = 12;

  // differential products
  reg signed [PROD_W+1:0] zr_pr_reg;
  reg signed [PROD_W+1:0] zi_pi_reg;
  reg signed [PROD_W+1:0] zi_pr_reg;
  reg signed [PROD_W+1:0] zr_pi_reg;
  reg signed [EW-1:0] re_d2_reg;
  reg signed [EW-1:0] im_d2_reg;

  // differential sums
  reg signed [D_W-1:0] diff_re_reg;
  reg signed [D_W-1:0] diff_im_reg;
  reg signed [EW-1:0] re_d3_reg;
  reg signed [EW-1:0] im_d3_reg;

  // the low eight bits are rounded away
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PROD_W+1:0] diff_re_sum = zr_pr_reg + zi_pi_reg - zi_pr_reg + zr_pi_reg + 128;
  wire signed [PROD_W+1:0] diff_im_sum = zr_pr_reg + zi_pi_reg + zi_pr_reg - zr_pi_reg + 128;
  /* verilator lint_on UNUSEDSIGNAL */

  function signed [D_W-1:0] clamp_diff;
    input signed [PROD_W-7:0] value;
    begin
      if (value > 2047) clamp_diff = 12'sd2047;
      else if (value < -2047) clamp_diff = -12'sd2047;
      else clamp_diff = value[D_W-1:0];
    end
  endfunction

  // metrics
  function signed [D_W-1:0] metric_sign;
    input signed [EW-1:0] value;
    input [8:0] level;
    reg signed [D_W-1:0] wide;
    reg signed [D_W-1:0] twice_level;
    begin
      wide = {{(D_W - EW) {value[EW-1]}}, value};
      twice_level = {2'b00, level, 1'b0};
      if (wide > twice_level) metric_sign = 2 * wide - twice_level;
      else if (wide < -twice_level) metric_sign = 2 * wide + twice_level;
      else metric_sign = wide;
    end
  endfunction

  function signed [D_W-1:0] metric_amp;
    input signed [EW-1:0] value;
    input [8:0] level;
    reg signed [D_W-1:0] wide;
    begin
      wide = {{(D_W - EW) {value[EW-1]}}, value};
      metric_amp = {2'b00, level, 1'b0} - (wide < 0 ? -wide : wide);
    end
  endfunction

  reg signed [D_W-1:0] metric_reg[0:3];
  reg signed [D_W+12:0] product_reg[0:3];
  reg signed [4:0] llr_reg[0:3];

  wire signed [D_W-1:0] re_wide = {{(D_W - EW) {re_d3_reg[EW-1]}}, re_d3_reg};
  wire signed [D_W-1:0] im_wide = {{(D_W - EW) {im_d3_reg[EW-1]}}, im_d3_reg};

  // rounding and saturation
  function signed [4:0] saturate;
    input signed [D_W+12:0] value;
    reg signed [D_W+12:0] rounded;
    begin
      rounded = (value + 512) >>> 10;
      if (rounded > 15) saturate = 5'sd15;
      else if (rounded < -15) saturate = -5'sd15;
      else saturate = rounded[4:0];
    end
  endfunction

  integer j;

  always @(posedge clk) begin
    if (tick) begin
      zr_pr_reg   <= s_re * s_prev_re;
      zi_pi_reg   <= s_im * s_prev_im;
      zi_pr_reg   <= s_im * s_prev_re;
      zr_pi_reg   <= s_re * s_prev_im;
      re_d2_reg   <= s_re;
      im_d2_reg   <= s_im;

      diff_re_reg <= clamp_diff(diff_re_sum[PROD_W+1:8]);
      diff_im_reg <= clamp_diff(diff_im_sum[PROD_W+1:8]);
      re_d3_reg   <= re_d2_reg;
      im_d3_reg   <= im_d2_reg;

      if (s_format) begin
        metric_reg[0] <= metric_sign(re_d3_reg, s_level);
        metric_reg[1] <= metric_sign(im_d3_reg, s_level);
        metric_reg[2] <= metric_amp(re_d3_reg, s_level);
        metric_reg[3] <= metric_amp(im_d3_reg, s_level);
      end else begin
        metric_reg[0] <= s_diff ? diff_re_reg : re_wide;
        metric_reg[1] <= s_diff ? diff_im_reg : im_wide;
        metric_reg[2] <= {D_W{1'b0}};
        metric_reg[3] <= {D_W{1'b0}};
      end

      for (j = 0; j < 4; j = j + 1) product_reg[j] <= metric_reg[j] * $signed({1'b0, s_scale});

      if (s_load) for (j = 0; j < 4; j = j + 1) llr_reg[j] <= saturate(product_reg[j]);
    end
  end

  assign m_llr = {llr_reg[3], llr_reg[2], llr_reg[1], llr_reg[0]};

endmodule
