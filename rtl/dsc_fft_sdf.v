`include "dsc_defs.vh"

module dsc_fft_sdf #(
    parameter LANES  = 256,
    parameter DELAY  = 4,
    parameter IN_W   = 11,
    parameter OUT_W  = IN_W + 1,
    parameter ROTATE = 0,
    parameter SIDE_W = 1
) (
    input                          clk,
    input                          rst,
    input                          tick,
    input                          s_valid,
    input      [              2:0] s_seq,
    input      [       SIDE_W-1:0] s_side,
    input      [ 2*LANES*IN_W-1:0] s_data,
    output reg                     m_valid,
    output reg [              2:0] m_seq,
    output reg [       SIDE_W-1:0] m_side,
    output reg [2*LANES*OUT_W-1:0] m_data
);

  // ROTATE: 0 none, 1 multiply by -j, 2 multiply by +j, on inputs at positions 3 mod 4
  localparam PHASE_BIT = $clog2(DELAY);
  localparam ROW_W = 2 * LANES * OUT_W;
  localparam [2:0] SEQ_STEP = DELAY[2:0];

  integer                      i;

  wire                         load = tick & s_valid;
  wire                         butterfly = s_seq[PHASE_BIT];
  wire                         rotate = (ROTATE != 0) && (s_seq[1:0] == 2'b11);

  // delay line as one vector, oldest row at the top
  reg        [DELAY*ROW_W-1:0] line_reg;
  wire       [      ROW_W-1:0] head = line_reg[DELAY*ROW_W-1-:ROW_W];
  reg        [      ROW_W-1:0] line_next;
  reg        [      ROW_W-1:0] out_next;
  reg signed [      OUT_W-1:0] in_re;
  reg signed [      OUT_W-1:0] in_im;
  reg signed [      OUT_W-1:0] b_re;
  reg signed [      OUT_W-1:0] b_im;
  reg signed [      OUT_W-1:0] a_re;
  reg signed [      OUT_W-1:0] a_im;

  // store the first half of each window, add and subtract in the second
  always @* begin
    for (i = 0; i < LANES; i = i + 1) begin
      in_re = {s_data[2*i*IN_W+IN_W-1], s_data[2*i*IN_W+:IN_W]};
      in_im = {s_data[(2*i+1)*IN_W+IN_W-1], s_data[(2*i+1)*IN_W+:IN_W]};
      b_re  = in_re;
      b_im  = in_im;
      if (rotate && ROTATE == 1) begin
        b_re = in_im;
        b_im = -in_re;
      end else if (rotate && ROTATE == 2) begin
        b_re = -in_im;
        b_im = in_re;
      end

      a_re = head[2*i*OUT_W+:OUT_W];
      a_im = head[(2*i+1)*OUT_W+:OUT_W];
      if (butterfly) begin
        out_next[2*i*OUT_W+:OUT_W]      = a_re + b_re;
        out_next[(2*i+1)*OUT_W+:OUT_W]  = a_im + b_im;
        line_next[2*i*OUT_W+:OUT_W]     = a_re - b_re;
        line_next[(2*i+1)*OUT_W+:OUT_W] = a_im - b_im;
      end else begin
        out_next[2*i*OUT_W+:OUT_W]      = a_re;
        out_next[(2*i+1)*OUT_W+:OUT_W]  = a_im;
        line_next[2*i*OUT_W+:OUT_W]     = b_re;
        line_next[(2*i+1)*OUT_W+:OUT_W] = b_im;
      end
    end
  end

  // delay line
  generate
    if (DELAY == 1) begin : g_single
      always @(posedge clk) begin
        if (load) line_reg <= line_next;
      end
    end else begin : g_shift
      always @(posedge clk) begin
        if (load) line_reg <= {line_reg[(DELAY-1)*ROW_W-1:0], line_next};
      end
    end
  endgenerate

  // output register
  always @(posedge clk) begin
    if (load) begin
      m_data <= out_next;
      m_seq  <= s_seq - SEQ_STEP;
      m_side <= s_side;
    end
  end

  always @(posedge clk) begin
    if (rst) m_valid <= 1'b0;
    else if (tick) m_valid <= s_valid;
  end

endmodule
