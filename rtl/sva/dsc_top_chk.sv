`include "dsc_defs.vh"
`include "dsc_regs.vh"

// simulation only: the synthesis front end rejects concurrent assertions
`ifndef SYNTHESIS

module dsc_top_chk #(
    parameter P = 160,
    parameter N = 2048
) (
    input                        clk,
    input                        rst,
    input                        adapt_rst,
    input                        adapt_tick,
    input                        demap_tick,
    input                        eq_valid,
    input                        ph_valid,
    input                        tap_cmd_valid,
    input [                 2:0] tap_cmd,
    input                        tap_busy,
    input [32*`DSC_NUM_STAT-1:0] stat_words,
    input [    `DSC_NUM_OWN-1:0] own_words,
    input                        timing_hold,
    input                        timing_enable,
    input                        m_llr_valid
);

  /* verilator lint_off UNUSEDPARAM */
  `include "dsc_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // properties start after the first reset, because state before it is random
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  // eq valid delayed by the phase-bus delay in word time
  logic [PH_DELAY-1:0] eq_line;

  always_ff @(posedge clk) begin
    if (adapt_rst) eq_line <= '0;
    else if (adapt_tick) eq_line <= {eq_line[PH_DELAY-2:0], eq_valid};
  end

  phase_word_at_ph_delay :
  assert property (@(posedge clk) disable iff (rst || !reset_seen || adapt_rst)
      adapt_tick |-> ph_valid == eq_line[PH_DELAY-1]);

  // TAP_BUSY is the equalizer's busy flag or a command arriving from the register file
  tap_busy_in_status :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      stat_words[32*`DSC_STAT_EQ_STATUS+`DSC_EQ_STATUS_TAP_BUSY] ==
      (tap_busy || (tap_cmd_valid && tap_cmd != 3'd0)));

  // the register file holds tap commands until the equalizer has left either reset
  no_tap_command_in_adapt_reset :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) adapt_rst |-> !tap_cmd_valid);

  // acquisition wiring
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] seq_state = stat_words[32*`DSC_STAT_SEQ_STATE+:32];
  /* verilator lint_on UNUSEDSIGNAL */

  hold_within_enable :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) timing_hold |-> timing_enable);

  hold_in_seq_state :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) seq_state[6] == timing_hold);

  idle_owns_nothing :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      seq_state[3:0] == 4'd0 |-> own_words == '0 && !timing_enable);

  llr_after_demap_tick :
  assert property (@(posedge clk) disable iff (!reset_seen) m_llr_valid |-> $past(demap_tick));

endmodule

bind dsc_top dsc_top_chk #(
    .P(P),
    .N(N)
) u_dsc_top_chk (
    .clk          (clk),
    .rst          (rst),
    .adapt_rst    (unit_rst[UNIT_ADAPT]),
    .adapt_tick   (unit_tick[UNIT_ADAPT]),
    .demap_tick   (unit_tick[UNIT_DEMAP]),
    .eq_valid     (eq_valid),
    .ph_valid     (ph_valid),
    .tap_cmd_valid(tap_cmd_valid),
    .tap_cmd      (tap_cmd),
    .tap_busy     (tap_busy),
    .stat_words   (stat_words),
    .own_words    (own_words),
    .timing_hold  (timing_hold),
    .timing_enable(timing_enable),
    .m_llr_valid  (m_llr_valid)
);

`endif
