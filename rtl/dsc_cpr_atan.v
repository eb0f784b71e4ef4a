`include "dsc_defs.vh"

module dsc_cpr_atan #(
    parameter IN_W = 40,
    parameter W    = 16,
    parameter ITER = 16,
    parameter Z    = 20
) (
    input                    clk,
    input                    tick,
    input  signed [IN_W-1:0] s_re,
    input  signed [IN_W-1:0] s_im,
    output        [   Z-5:0] m_angle
);

  localparam STAGES = ITER / 2;
  localparam XW = W + 3;
  localparam SHIFT_W = $clog2(IN_W + 1);
  localparam TOP = W - 2;

  // leading bit
  reg signed [IN_W-1:0] norm_re_reg;
  reg signed [IN_W-1:0] norm_im_reg;
  reg [SHIFT_W-1:0] norm_shift_reg;

  wire [IN_W-1:0] magnitude = (s_re ^ {IN_W{s_re[IN_W-1]}}) | (s_im ^ {IN_W{s_im[IN_W-1]}});

  function [SHIFT_W-1:0] shift_of;
    input [IN_W-1:0] value;
    integer b;
    /* verilator lint_off UNUSEDSIGNAL */
    integer amount;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      amount = 0;
      for (b = TOP + 1; b < IN_W; b = b + 1) if (value[b]) amount = b - TOP;
      shift_of = amount[SHIFT_W-1:0];
    end
  endfunction

  // shift
  reg signed  [   W-1:0] in_re_reg;
  reg signed  [   W-1:0] in_im_reg;

  // the shift leaves the top bits equal to the sign
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [IN_W-1:0] shifted_re = norm_re_reg >>> norm_shift_reg;
  wire signed [IN_W-1:0] shifted_im = norm_im_reg >>> norm_shift_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  // fold into the right half plane
  reg signed  [  XW-1:0] x_reg                                              [0:STAGES];
  reg signed  [  XW-1:0] y_reg                                              [0:STAGES];
  reg         [   Z-1:0] z_reg                                              [0:STAGES];

  wire signed [  XW-1:0] wide_re = {{(XW - W) {in_re_reg[W-1]}}, in_re_reg};
  wire signed [  XW-1:0] wide_im = {{(XW - W) {in_im_reg[W-1]}}, in_im_reg};

  always @(posedge clk) begin
    if (tick) begin
      norm_re_reg <= s_re;
      norm_im_reg <= s_im;
      norm_shift_reg <= shift_of(magnitude);

      in_re_reg <= shifted_re[W-1:0];
      in_im_reg <= shifted_im[W-1:0];

      if (in_re_reg < 0) begin
        x_reg[0] <= -wide_re;
        y_reg[0] <= -wide_im;
        z_reg[0] <= {1'b1, {(Z - 1) {1'b0}}};
      end else begin
        x_reg[0] <= wide_re;
        y_reg[0] <= wide_im;
        z_reg[0] <= {Z{1'b0}};
      end
    end
  end

  // two iterations per stage
  genvar s;
  generate
    for (s = 0; s < STAGES; s = s + 1) begin : g_stage
      localparam [4:0] INDEX_A = 2 * s;
      localparam [4:0] INDEX_B = 2 * s + 1;
      wire [ 23:0] table_a;
      wire [ 23:0] table_b;
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ 23:0] round_a = table_a + (24'd1 << (23 - Z));
      wire [ 23:0] round_b = table_b + (24'd1 << (23 - Z));
      /* verilator lint_on UNUSEDSIGNAL */
      wire [Z-1:0] step_a = round_a[23-:Z];
      wire [Z-1:0] step_b = round_b[23-:Z];

      dsc_cpr_atan_table u_table_a (
          .s_index(INDEX_A),
          .m_angle(table_a)
      );

      dsc_cpr_atan_table u_table_b (
          .s_index(INDEX_B),
          .m_angle(table_b)
      );

      wire signed [XW-1:0] x_a = y_reg[s] >= 0 ? x_reg[s] + (y_reg[s] >>> (2 * s)) : x_reg[s] - (y_reg[s] >>> (2 * s));
      wire signed [XW-1:0] y_a = y_reg[s] >= 0 ? y_reg[s] - (x_reg[s] >>> (2 * s)) : y_reg[s] + (x_reg[s] >>> (2 * s));
      wire [Z-1:0] z_a = y_reg[s] >= 0 ? z_reg[s] + step_a : z_reg[s] - step_a;

      wire signed [XW-1:0] x_b = y_a >= 0 ? x_a + (y_a >>> (2 * s + 1)) : x_a - (y_a >>> (2 * s + 1));
      wire signed [XW-1:0] y_b = y_a >= 0 ? y_a - (x_a >>> (2 * s + 1)) : y_a + (x_a >>> (2 * s + 1));
      wire [Z-1:0] z_b = y_a >= 0 ? z_a + step_b : z_a - step_b;

      always @(posedge clk) begin
        if (tick) begin
          x_reg[s+1] <= x_b;
          y_reg[s+1] <= y_b;
          z_reg[s+1] <= z_b;
        end
      end
    end
  endgenerate

  // rounded angle, combinational from the last stage
  /* verilator lint_off UNUSEDSIGNAL */
  wire [Z-1:0] rounded = z_reg[STAGES] + 8;
  /* verilator lint_on UNUSEDSIGNAL */
  assign m_angle = rounded[Z-1:4];

endmodule
