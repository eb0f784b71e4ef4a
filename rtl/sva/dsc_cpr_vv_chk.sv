`include "dsc_defs.vh"

// simulation only: the synthesis front end rejects concurrent assertions
`ifndef SYNTHESIS

module dsc_cpr_vv_chk #(
    parameter WORDS = 3,
    parameter S_W   = 23
) (
    input             clk,
    input             rst,
    input             tick,
    input             sum_valid,
    input [WORDS-1:0] written_reg,
    input [  S_W-1:0] running_re_reg,
    input [  S_W-1:0] running_im_reg
);

  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  // words written since the reset fill the line from the newest end
  written_from_newest :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) ((written_reg + 1'b1) & written_reg) == '0);

  running_sum_moves_only_with_valid :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !$past(
      rst
  ) && (running_re_reg != $past(
      running_re_reg
  ) || running_im_reg != $past(
      running_im_reg
  )) |-> $past(
      tick && sum_valid
  ));

  cleared_after_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) $past(
      rst
  ) |-> written_reg == '0 && running_re_reg == '0 && running_im_reg == '0);

endmodule

bind dsc_cpr_vv dsc_cpr_vv_chk #(
    .WORDS(WORDS),
    .S_W  (S_W)
) u_dsc_cpr_vv_chk (
    .clk           (clk),
    .rst           (rst),
    .tick          (tick),
    .sum_valid     (valid_reg[6]),
    .written_reg   (written_reg),
    .running_re_reg(running_re_reg),
    .running_im_reg(running_im_reg)
);

`endif
