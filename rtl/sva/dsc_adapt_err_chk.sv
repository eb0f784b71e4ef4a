`include "dsc_defs.vh"

// simulation only: the synthesis front end rejects concurrent assertions
`ifndef SYNTHESIS

module dsc_adapt_err_chk #(
    parameter GRID_W = 21
) (
    input              clk,
    input              tick,
    input              grid_e5_reg,
    input [GRID_W-1:0] grid_re,
    input [GRID_W-1:0] grid_im
);

  localparam ERR_W = GRID_W - 9;

  // the unit has no reset, so its stages hold inputs only after five ticks
  /* verilator lint_off PROCASSINIT */
  logic [2:0] ticks_seen = 3'd0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (tick && ticks_seen != 3'd7) ticks_seen <= ticks_seen + 3'd1;
  end

  wire signed [ERR_W-1:0] grid_err_re = grid_re[GRID_W-1:9];
  wire signed [ERR_W-1:0] grid_err_im = grid_im[GRID_W-1:9];

  // the grid error is taken without saturation
  grid_error_in_range :
  assert property (@(posedge clk) disable iff (ticks_seen < 3'd6) tick && grid_e5_reg |->
      grid_err_re >= -726 && grid_err_re <= 726 && grid_err_im >= -726 && grid_err_im <= 726);

endmodule

bind dsc_adapt_err dsc_adapt_err_chk #(
    .GRID_W(GRID_W)
) u_dsc_adapt_err_chk (
    .clk        (clk),
    .tick       (tick),
    .grid_e5_reg(grid_e5_reg),
    .grid_re    (grid_re),
    .grid_im    (grid_im)
);

`endif
