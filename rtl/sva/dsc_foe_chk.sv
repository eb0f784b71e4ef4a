`include "dsc_defs.vh"

// simulation only: the synthesis front end rejects concurrent assertions
`ifndef SYNTHESIS

module dsc_foe_chk (
    input            clk,
    input            rst,
    input            tick,
    input            load,
    input            cfg_preload,
    input            track_reg,
    input            estimate_tracked_reg,
    input            est_valid,
    input            est_tracked,
    input [    19:0] freq_reg,
    input [32*2-1:0] stat_foe
);

  // properties start after the first reset, because state before it is random
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  reserved_status_bits_zero :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      stat_foe[30:20] == '0 && stat_foe[63:52] == '0);

  // an estimate of a window taken with TRACK clear never reaches F
  tracked_estimate_is_an_estimate :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) est_tracked |-> est_valid);

  freq_moves_only_on_preload_or_tracked_estimate :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      !$past(rst) && freq_reg != $past(freq_reg)
      |-> $past(tick) && ($past(load && cfg_preload) || $past(estimate_tracked_reg && track_reg)));

  // test plan cover points: an estimate within 4,096 (2^-20 turn per symbol, about
  // 125 MHz) of the capture range edge of +-3 GHz, which is +-98,304
  localparam signed [19:0] EDGE = 20'sd94208;

  wire estimate_seen = stat_foe[31];
  wire signed [19:0] estimate = stat_foe[19:0];

  c_offset_edge_positive :
  cover property (@(posedge clk) disable iff (rst || !reset_seen) estimate_seen && estimate >= EDGE);

  c_offset_edge_negative :
  cover property (@(posedge clk) disable iff (rst || !reset_seen) estimate_seen && estimate <= -EDGE);

endmodule

bind dsc_foe dsc_pipe_chk #(
    .LATENCY(7),
    .HOLD_W (2 + `DSC_EPOCH_W + 2 * P * `DSC_EQ_W + 2 * 20 + 32 * 2)
) u_dsc_foe_pipe_chk (
    .clk    (clk),
    .rst    (rst),
    .tick   (tick),
    .s_valid(s_eq_valid),
    .s_first(s_eq_first),
    .s_epoch(s_eq_epoch),
    .m_valid(m_foe_valid),
    .m_first(m_foe_first),
    .m_epoch(m_foe_epoch),
    .m_hold ({m_foe_valid, m_foe_first, m_foe_epoch, m_foe_x, m_foe_y, m_foe_nco, m_foe_freq, stat_foe})
);

bind dsc_foe dsc_foe_chk u_dsc_foe_chk (
    .clk                 (clk),
    .rst                 (rst),
    .tick                (tick),
    .load                (load),
    .cfg_preload         (cfg_preload),
    .track_reg           (track_reg),
    .estimate_tracked_reg(estimate_tracked_reg),
    .est_valid           (est_valid),
    .est_tracked         (est_tracked),
    .freq_reg            (freq_reg),
    .stat_foe            (stat_foe)
);

`endif
