`include "dsc_defs.vh"

// simulation only: the synthesis front end rejects concurrent assertions
`ifndef SYNTHESIS

module dsc_cpr_slip_chk #(
    parameter NG = 20
) (
    input          clk,
    input          rst,
    input          tick,
    input          s_valid,
    input [   1:0] state_reg,
    input          m_slip,
    input [  15:0] m_count,
    input [NG-1:0] group_far,
    input          enter,
    input          outside_reg,
    input          slip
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

  // test plan cover points: a quarter-turn slip whose step lies between two
  // groups of one word, or between two words, and the word after it not counted again
  c_slip_inside_word :
  cover property (@(posedge clk) disable iff (rst || !reset_seen) slip && !group_far[0] && group_far[NG-1]);

  c_slip_between_words :
  cover property (@(posedge clk) disable iff (rst || !reset_seen) slip && &group_far);

  c_slip_not_counted_twice :
  cover property (@(posedge clk) disable iff (rst || !reset_seen) tick && s_valid && enter && outside_reg);

endmodule

bind dsc_cpr_slip dsc_cpr_slip_chk #(
    .NG(NG)
) u_dsc_cpr_slip_chk (
    .clk        (clk),
    .rst        (rst),
    .tick       (tick),
    .s_valid    (s_valid),
    .state_reg  (state_reg),
    .m_slip     (m_slip),
    .m_count    (m_count),
    .group_far  (group_far),
    .enter      (enter),
    .outside_reg(outside_reg),
    .slip       (slip)
);

`endif
