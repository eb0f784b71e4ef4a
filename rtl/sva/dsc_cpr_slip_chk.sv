`include "dsc_defs.vh"

// simulation only: the synthesis front end rejects concurrent assertions
`ifndef SYNTHESIS

module dsc_cpr_slip_chk (
    input        clk,
    input        rst,
    input        tick,
    input        s_valid,
    input [ 1:0] state_reg,
    input        m_slip,
    input [15:0] m_count
);

  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  slip_only_on_valid_tick :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) m_slip |-> tick && s_valid);

  no_slip_while_seeding :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) state_reg != 2'd2 |-> !m_slip);

  count_follows_slip :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      !$past(rst) && m_count != $past(m_count) |-> $past(m_slip) && m_count == $past(m_count) + 16'd1);

endmodule

bind dsc_cpr_slip dsc_cpr_slip_chk u_dsc_cpr_slip_chk (
    .clk      (clk),
    .rst      (rst),
    .tick     (tick),
    .s_valid  (s_valid),
    .state_reg(state_reg),
    .m_slip   (m_slip),
    .m_count  (m_count)
);

`endif
