`include "dsc_defs.vh"

// simulation only: the synthesis front end rejects concurrent assertions
`ifndef SYNTHESIS

module dsc_cpr_bps_chk #(
    parameter SYMS = 80
) (
    input clk,
    input rst,
    input tick,
    input [SYMS/4*10-1:0] m_theta
);

  localparam NG = SYMS / 4;

  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  logic [NG-1:0] fine_grid;

  always_comb begin
    for (int g = 0; g < NG; g++) fine_grid[g] = m_theta[g*10+:3] == 3'd0;
  end

  theta_on_fine_grid :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) $past(tick) |-> &fine_grid);

  theta_holds_between_ticks :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !tick |=> $stable(m_theta));

endmodule

bind dsc_cpr_bps dsc_cpr_bps_chk #(
    .SYMS(SYMS)
) u_dsc_cpr_bps_chk (
    .clk    (clk),
    .rst    (rst),
    .tick   (tick),
    .m_theta(m_theta)
);

`endif
