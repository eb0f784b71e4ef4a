`include "dsc_defs.vh"

// simulation only: the synthesis front end rejects concurrent assertions
`ifndef SYNTHESIS

module dsc_cpr_chk #(
    parameter P = 160
) (
    input            clk,
    input            rst,
    input            tick,
    input            m_cpr_valid,
    input            m_ph_valid,
    input [32*2-1:0] stat_cpr,
    input            evt_cpr_slip
);

  // properties start after the first reset, because state before it is random
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  phase_valid_with_words :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) m_ph_valid == m_cpr_valid);

  slip_after_tick :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) evt_cpr_slip |-> $past(tick));

  // words with slips can follow each other, so only a cycle without a tick ends the pulse
  slip_single_pulse :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      evt_cpr_slip && !tick |=> !evt_cpr_slip);

  slip_counted :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      evt_cpr_slip |-> stat_cpr[31:0] != $past(
      stat_cpr[31:0]
  ));

  reserved_status_bits_zero :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      stat_cpr[47:46] == '0 && stat_cpr[63:62] == '0);

  no_slip_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) rst |=> !evt_cpr_slip);

endmodule

bind dsc_cpr dsc_pipe_chk #(
    .LATENCY(28 + 2 * ((14 + P / 8 - 1) / (P / 8))),
    .HOLD_W (1 + 2 * P * `DSC_EQ_W + P * `DSC_PH_W + 32 * 2)
) u_dsc_cpr_pipe_chk (
    .clk    (clk),
    .rst    (rst),
    .tick   (tick),
    .s_valid(s_foe_valid),
    .s_first(s_foe_first),
    .s_epoch(s_foe_epoch),
    .m_valid(m_cpr_valid),
    .m_first(m_cpr_first),
    .m_epoch(m_cpr_epoch),
    .m_hold ({m_cpr_valid, m_cpr_x, m_cpr_y, m_ph_x, m_ph_y, stat_cpr})
);

bind dsc_cpr dsc_cpr_chk #(
    .P(P)
) u_dsc_cpr_chk (
    .clk         (clk),
    .rst         (rst),
    .tick        (tick),
    .m_cpr_valid (m_cpr_valid),
    .m_ph_valid  (m_ph_valid),
    .stat_cpr    (stat_cpr),
    .evt_cpr_slip(evt_cpr_slip)
);

`endif
