`include "dsc_defs.vh"

module dsc_fe_gain #(
    parameter P = 160
) (
    input                          clk,
    input                          tick,
    input      [         P*11-1:0] s_i,
    input      [         P*11-1:0] s_q,
    input      [             15:0] gain,
    output reg [2*P*`DSC_FE_W-1:0] m_data
);

  localparam IN_W = 11;
  localparam GAIN_W = 16;
  localparam PROD_W = IN_W + GAIN_W + 1;
  localparam OUT_W = `DSC_FE_W;
  localparam FRAC = 12;

  integer                    j;

  // products, the gain is unsigned
  wire signed [  PROD_W-1:0] gain_ext = {{(PROD_W - GAIN_W) {1'b0}}, gain};
  reg         [P*PROD_W-1:0] gi_next;
  reg         [P*PROD_W-1:0] gq_next;
  reg         [P*PROD_W-1:0] gi_reg;
  reg         [P*PROD_W-1:0] gq_reg;
  reg signed  [  PROD_W-1:0] in_i;
  reg signed  [  PROD_W-1:0] in_q;

  always @* begin
    for (j = 0; j < P; j = j + 1) begin
      in_i = {{(PROD_W - IN_W) {s_i[j*IN_W+IN_W-1]}}, s_i[j*IN_W+:IN_W]};
      in_q = {{(PROD_W - IN_W) {s_q[j*IN_W+IN_W-1]}}, s_q[j*IN_W+:IN_W]};
      gi_next[j*PROD_W+:PROD_W] = in_i * gain_ext;
      gq_next[j*PROD_W+:PROD_W] = in_q * gain_ext;
    end
  end

  always @(posedge clk) begin
    if (tick) begin
      gi_reg <= gi_next;
      gq_reg <= gq_next;
    end
  end

  // round half up to half lsb and saturate to the fe bus
  reg [2*P*OUT_W-1:0] out_next;

  always @* begin
    for (j = 0; j < P; j = j + 1) begin
      out_next[(2*j)*OUT_W+:OUT_W]   = round_saturate(gi_reg[j*PROD_W+:PROD_W]);
      out_next[(2*j+1)*OUT_W+:OUT_W] = round_saturate(gq_reg[j*PROD_W+:PROD_W]);
    end
  end

  always @(posedge clk) begin
    if (tick) m_data <= out_next;
  end

  // drops the low bits, so only the bits above FRAC are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [OUT_W-1:0] round_saturate;
    input [PROD_W-1:0] product;
    reg [PROD_W-1:0] value;
    begin
      value = product + ({{(PROD_W - 1) {1'b0}}, 1'b1} << (FRAC - 1));
      if (value[PROD_W-1:FRAC+OUT_W-1] == {(PROD_W - FRAC - OUT_W + 1) {value[PROD_W-1]}})
        round_saturate = value[FRAC+:OUT_W];
      else round_saturate = {value[PROD_W-1], {(OUT_W - 1) {~value[PROD_W-1]}}};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
