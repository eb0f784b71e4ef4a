`include "dsc_defs.vh"

// simulation only: the synthesis front end rejects concurrent assertions
`ifndef SYNTHESIS

module dsc_monitor_chk (
    input        clk,
    input        rst,
    input        tick,
    input        sig_write,
    input        tap_write,
    input        sym_done_x,
    input        sym_done_y,
    input        tap_done,
    input        capture,
    input        last,
    input [ 5:0] tap_pointer,
    input [31:0] snr_reg,
    input [31:0] evm_reg,
    input [31:0] scale_reg,
    input [15:0] dgd_reg,
    input [15:0] pdl_reg,
    input [15:0] windows_reg,
    input        m_mon_valid
);

  // properties start after the first reset, because state before it is random
  /* verilator lint_off PROCASSINIT */
  reg reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst || !reset_seen);

  // ticks since the last word of the previous window
  reg [31:0] since_last_reg;
  reg        window_seen_reg;

  always @(posedge clk) begin
    if (rst) begin
      since_last_reg  <= 32'd0;
      window_seen_reg <= 1'b0;
    end else if (tick) begin
      since_last_reg  <= last ? 32'd0 : since_last_reg + 32'd1;
      window_seen_reg <= window_seen_reg | last;
    end
  end

  a_results_on_tick :
  assert property (!tick |=> $stable(
      snr_reg
  ) && $stable(
      evm_reg
  ) && $stable(
      scale_reg
  ) && $stable(
      dgd_reg
  ) && $stable(
      pdl_reg
  ) && $stable(
      windows_reg
  ));

  a_valid_one_tick :
  assert property (m_mon_valid && tick |=> !m_mon_valid);

  a_valid_after_write :
  assert property (sig_write |=> m_mon_valid);

  // the sequential engines must have finished by the fixed write ticks
  a_signal_ready :
  assert property (sig_write |-> sym_done_x && sym_done_y);

  a_tap_ready :
  assert property (tap_write |-> tap_done);

  a_write_tick :
  assert property (sig_write |-> tick && window_seen_reg && since_last_reg == 32'd127 && !last);

  a_snapshot_held :
  assert property (tap_pointer != 6'd0 |-> !capture);

  a_pointer_range :
  assert property (tap_pointer < 6'd60);

endmodule

bind dsc_monitor dsc_monitor_chk u_dsc_monitor_chk (.*);

`endif
