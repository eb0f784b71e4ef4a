`include "dsc_defs.vh"

// simulation only: the synthesis front end rejects concurrent assertions
`ifndef SYNTHESIS

module dsc_adapt_chk (
    input clk,
    input rst,
    input tick,
    input tap_cmd_valid,
    input [2:0] tap_cmd,
    input tap_busy,
    input [2*`DSC_NUM_TAPS*`DSC_TAP_W-1:0] m_tap,
    input [32*3-1:0] stat_eq,
    input evt_eq_reinit,
    input reseed,
    input check,
    input [1:0] upd_mode,
    input [26:0] metric,
    input [15:0] upd_threshold
);

  // properties start after the first reset, because state before it is random
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  // taps and status change only in word time, apart from the busy flag
  taps_hold_between_ticks :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !tick |=> $stable(m_tap));

  status_holds_between_ticks :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !tick |=> $stable(
      stat_eq[95:32]
  ) && $stable(
      stat_eq[2:0]
  ));

  // the event is a single pulse in the cycle after a tick
  reinit_single_pulse :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) evt_eq_reinit |=> !evt_eq_reinit);

  reinit_after_tick :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) evt_eq_reinit |-> $past(tick));

  reinit_counted :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) evt_eq_reinit |-> stat_eq[47:32] == $past(
      stat_eq[47:32]
  ) + 16'd1);

  // one command at a time, executed at the next tick
  no_command_while_busy :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) tap_busy |-> !tap_cmd_valid);

  command_sets_busy :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) tap_cmd_valid && tap_cmd != 3'd0 |=> tap_busy);

  busy_clears_at_tick :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) tap_busy && tick |=> !tap_busy);

  reserved_status_zero :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      stat_eq[31:4] == '0 && stat_eq[63:48] == '0 && stat_eq[95:91] == '0);

  // the status bit also shows a command in the cycle it arrives
  wire command_in = tap_cmd_valid && tap_cmd != 3'd0;

  busy_mirrored_in_status :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      stat_eq[3] == (tap_busy || command_in));

  busy_held_until_tick :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) tap_busy && !tick |=> tap_busy);

  // test plan cover points
  localparam [1:0] MODE_HOLD = 2'd0;
  localparam [1:0] MODE_CMA = 2'd1;

  reg reseeded_reg;

  always_ff @(posedge clk) begin
    if (rst) reseeded_reg <= 1'b0;
    else if (reseed) reseeded_reg <= 1'b1;
  end

  // both outputs on one polarization: the determinant check re-seeds in cma
  c_cma_singular_reseed :
  cover property (@(posedge clk) disable iff (rst || !reset_seen) reseed && upd_mode == MODE_CMA);

  // a later check after the re-seed finds the determinant above the threshold
  c_reseed_recovered :
  cover property (@(posedge clk) disable iff (rst || !reset_seen)
      reseeded_reg && tick && check && upd_mode != MODE_HOLD && metric >= {11'd0, upd_threshold});

endmodule

bind dsc_adapt dsc_adapt_chk u_dsc_adapt_chk (
    .clk          (clk),
    .rst          (rst),
    .tick         (tick),
    .tap_cmd_valid(tap_cmd_valid),
    .tap_cmd      (tap_cmd),
    .tap_busy     (tap_busy),
    .m_tap        (m_tap),
    .stat_eq      (stat_eq),
    .evt_eq_reinit(evt_eq_reinit),
    .reseed       (reseed),
    .check        (check),
    .upd_mode     (upd_mode),
    .metric       (metric),
    .upd_threshold(upd_threshold)
);

`endif
