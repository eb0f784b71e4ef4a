`include "dsc_defs.vh"

// simulation only: the synthesis front end rejects concurrent assertions
`ifndef SYNTHESIS

module dsc_cpr_gain_chk #(
    parameter SYMS = 80
) (
    input                        clk,
    input                        rst,
    input                        tick,
    input                        s_active,
    input [SYMS*2*`DSC_EQ_W-1:0] s_z,
    input [SYMS*2*`DSC_EQ_W-1:0] m_z,
    input [                23:0] acc_reg,
    input [                 4:0] update_reg
);

  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  unity_when_inactive :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !s_active |-> m_z == s_z);

  gain_moves_only_on_update :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !$past(
      rst
  ) && acc_reg != $past(
      acc_reg
  ) |-> $past(
      tick && update_reg[4]
  ));

  unity_after_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) $past(rst) |-> acc_reg == 24'h40_0000);

endmodule

bind dsc_cpr_gain dsc_cpr_gain_chk #(
    .SYMS(SYMS)
) u_dsc_cpr_gain_chk (
    .clk       (clk),
    .rst       (rst),
    .tick      (tick),
    .s_active  (s_active),
    .s_z       (s_z),
    .m_z       (m_z),
    .acc_reg   (acc_reg),
    .update_reg(update_reg)
);

`endif
