`include "dsc_defs.vh"

module dsc_foe_angle #(
    parameter SYMS = 80
) (
    input                clk,
    input                tick,
    input  [       19:0] s_nco,
    input  [       19:0] s_freq,
    output [SYMS*10-1:0] m_angle
);

  reg [19:0] nco_reg;

  // offsets k * F modulo one turn, then the rounded angle
  genvar k;
  generate
    for (k = 0; k < SYMS; k = k + 1) begin : g_pos
      localparam [19:0] POSITION = k;
      reg  [19:0] offset_reg;
      reg  [ 9:0] angle_reg;
      // the low ten bits are rounded away
      /* verilator lint_off UNUSEDSIGNAL */
      wire [19:0] phase = nco_reg + offset_reg + 20'd512;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        if (tick) begin
          offset_reg <= POSITION * s_freq;
          angle_reg  <= phase[19:10];
        end
      end

      assign m_angle[k*10+:10] = angle_reg;
    end
  endgenerate

  always @(posedge clk) begin
    if (tick) nco_reg <= s_nco;
  end

endmodule
