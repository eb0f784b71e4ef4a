`include "dsc_defs.vh"

module dsc_fft_w8 #(
    parameter LANES   = 256,
    parameter IN_W    = 12,
    parameter OUT_W   = IN_W + 1,
    parameter INVERSE = 0
) (
    input                      clk,
    input  [              1:0] enable,
    input  [              2:0] s_seq,
    input  [ 2*LANES*IN_W-1:0] s_data,
    output [2*LANES*OUT_W-1:0] m_data
);

  `include "dsc_fft_twiddle.vh"

  localparam OP_W = IN_W + 1;
  localparam PROD_W = OP_W + 9;
  localparam signed [9:0] ROT8 = FFT_ROT8[9:0];

  integer i;

  // rotation by W_8^(+-p) for elements at positions 4 + p
  wire [1:0] code = s_seq[2] ? s_seq[1:0] : 2'd0;
  reg rotate_reg;

  always @(posedge clk) begin
    if (enable[0]) rotate_reg <= code[0];
  end

  // operands: (d_re +- d_im) for the odd powers, a quarter turn for code 2
  reg signed [        OP_W-1:0] re;
  reg signed [        OP_W-1:0] im;
  reg        [2*LANES*OP_W-1:0] op_next;
  reg        [2*LANES*OP_W-1:0] op_reg;

  always @* begin
    for (i = 0; i < LANES; i = i + 1) begin
      re = {s_data[2*i*IN_W+IN_W-1], s_data[2*i*IN_W+:IN_W]};
      im = {s_data[(2*i+1)*IN_W+IN_W-1], s_data[(2*i+1)*IN_W+:IN_W]};
      case (code)
        2'd1: begin
          op_next[2*i*OP_W+:OP_W]     = INVERSE ? re - im : re + im;
          op_next[(2*i+1)*OP_W+:OP_W] = INVERSE ? re + im : im - re;
        end
        2'd2: begin
          op_next[2*i*OP_W+:OP_W]     = INVERSE ? -im : im;
          op_next[(2*i+1)*OP_W+:OP_W] = INVERSE ? re : -re;
        end
        2'd3: begin
          op_next[2*i*OP_W+:OP_W]     = INVERSE ? -re - im : im - re;
          op_next[(2*i+1)*OP_W+:OP_W] = INVERSE ? re - im : -re - im;
        end
        default: begin
          op_next[2*i*OP_W+:OP_W]     = re;
          op_next[(2*i+1)*OP_W+:OP_W] = im;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (enable[0]) op_reg <= op_next;
  end

  // multiply by 181 and round
  reg signed [        PROD_W-1:0] operand;
  reg        [2*LANES*PROD_W-1:0] product;
  wire       [ 2*LANES*OUT_W-1:0] rounded;
  reg        [ 2*LANES*OUT_W-1:0] out_reg;

  always @* begin
    for (i = 0; i < 2 * LANES; i = i + 1) begin
      operand = {{(PROD_W - OP_W) {op_reg[i*OP_W+OP_W-1]}}, op_reg[i*OP_W+:OP_W]};
      product[i*PROD_W+:PROD_W] = operand * ROT8;
    end
  end

  dsc_fft_round #(
      .COUNT   (2 * LANES),
      .IN_W    (PROD_W),
      .SHIFT   (FFT_ROT8_FRAC),
      .OUT_W   (OUT_W),
      .SUBTRACT(0),
      .SATURATE(0)
  ) u_round (
      .addend_a(product),
      .addend_b({(2 * LANES) {{PROD_W{1'b0}}}}),
      .result  (rounded)
  );

  always @(posedge clk) begin
    if (enable[1]) out_reg <= rotate_reg ? rounded : op_reg;
  end

  assign m_data = out_reg;

endmodule
