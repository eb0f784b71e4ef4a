`include "dsc_defs.vh"

// simulation only: the synthesis front end rejects concurrent assertions
`ifndef SYNTHESIS

module dsc_timing_chk (
    input clk,
    input rst,
    input tick,
    input s_hold,
    input m_clk_step_valid,
    input m_clk_step_dir,
    input m_lock,
    input [32*3-1:0] stat_timing,
    input evt_timing_lock
);

  // properties start after the first reset, because state before it is random
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  step_after_tick :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) m_clk_step_valid |-> $past(
      tick
  ));

  no_step_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) rst |=> !m_clk_step_valid && !evt_timing_lock);

  no_step_when_held :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) m_clk_step_valid |-> !$past(
      s_hold
  ));

  direction_changes_with_step :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !$past(
      rst
  ) && m_clk_step_dir != $past(
      m_clk_step_dir
  ) |-> m_clk_step_valid);

  lock_event_on_rise :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      evt_timing_lock |-> m_lock && !$past(
      m_lock
  ));

  lock_in_status :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) stat_timing[0] == m_lock);

  status_holds_between_ticks :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !tick |=> $stable(
      stat_timing
  ) && $stable(
      m_lock
  ));

endmodule

bind dsc_timing dsc_timing_chk u_dsc_timing_chk (
    .clk             (clk),
    .rst             (rst),
    .tick            (tick),
    .s_hold          (s_hold),
    .m_clk_step_valid(m_clk_step_valid),
    .m_clk_step_dir  (m_clk_step_dir),
    .m_lock          (m_lock),
    .stat_timing     (stat_timing),
    .evt_timing_lock (evt_timing_lock)
);

`endif
