`include "dsc_defs.vh"

module dsc_frontend_chk #(
    parameter P = 160,
    parameter N = 2048
) (
    input                   clk,
    input                   rst,
    input                   tick,
    input                   s_adc_valid,
    input                   s_adc_first,
    input        [     1:0] s_adc_epoch,
    input                   m_fe_valid,
    input                   m_fe_first,
    input        [     1:0] m_fe_epoch,
    input        [P*20-1:0] m_fe_x,
    input        [P*20-1:0] m_fe_y,
    input        [32*9-1:0] stat_fe,
    input                   evt_stat_done,
    input signed [    31:0] dc_estimate_0,
    input signed [    31:0] dc_estimate_3,
    input signed [    10:0] dc_round_0,
    input signed [    10:0] dc_round_3,
    input                   window_enable,
    input                   window_restart,
    input        [    30:0] window_index,
    input        [    30:0] window_last_index
);

  wire [15:0] stat_count = stat_fe[6*32+:16];

  // the unit reset comes through a register pipeline that starts at random
  // values, so state is only checked once a reset has been seen
  reg reset_seen;
  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  wire unchecked = rst || !reset_seen;

  /* verilator lint_off UNUSEDPARAM */
  `include "dsc_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // expected sideband at the output, FE_LATENCY + 1 register stages
  localparam STAGES = FE_LATENCY + 1;

  reg [  STAGES-1:0] expect_valid;
  reg [  STAGES-1:0] expect_first;
  reg [2*STAGES-1:0] expect_epoch;

  always @(posedge clk) begin
    if (rst) expect_valid <= {STAGES{1'b0}};
    else if (tick) expect_valid <= {expect_valid[STAGES-2:0], s_adc_valid};
  end

  always @(posedge clk) begin
    if (tick) begin
      expect_first <= {expect_first[STAGES-2:0], s_adc_first};
      expect_epoch <= {expect_epoch[2*STAGES-3:0], s_adc_epoch};
    end
  end

  // the sideband passes through unchanged with the stated latency
  fe_latency_valid :
  assert property (@(posedge clk) disable iff (unchecked) m_fe_valid == expect_valid[STAGES-1]);

  fe_latency_sideband :
  assert property (@(posedge clk) disable iff (unchecked)
      m_fe_valid |-> m_fe_first == expect_first[STAGES-1] && m_fe_epoch == expect_epoch[2*STAGES-1-:2]);

  // the bus leaves reset empty and moves only on a tick
  fe_valid_cleared_by_reset :
  assert property (@(posedge clk) rst |=> !m_fe_valid);

  fe_bus_holds_between_ticks :
  assert property (@(posedge clk) disable iff (unchecked) !tick |=> $stable(
      {m_fe_valid, m_fe_first, m_fe_epoch, m_fe_x, m_fe_y}
  ));

  fe_bus_known_when_valid :
  assert property (@(posedge clk) disable iff (unchecked) m_fe_valid |-> !$isunknown(
      {m_fe_first, m_fe_epoch, m_fe_x, m_fe_y}
  ));

  // status moves only with a tick, and the count with the event
  stat_holds_between_ticks :
  assert property (@(posedge clk) disable iff (unchecked) !tick |=> $stable(stat_fe));

  stat_event_follows_tick :
  assert property (@(posedge clk) disable iff (unchecked) evt_stat_done |-> $past(tick));

  stat_count_steps_with_event :
  assert property (@(posedge clk) disable iff (unchecked) ##1 (stat_count != $past(
      stat_count
  )) |-> evt_stat_done && stat_count == $past(
      stat_count
  ) + 16'd1);

  stat_event_steps_count :
  assert property (@(posedge clk) disable iff (unchecked) ##1 evt_stat_done |-> stat_count == $past(
      stat_count
  ) + 16'd1);

  // the running mean stays inside the range of the word means
  dc_estimate_in_range :
  assert property (@(posedge clk) disable iff (unchecked)
      dc_estimate_0 >= -(32'sd1 <<< 28) && dc_estimate_0 <= (32'sd1 <<< 28) &&
      dc_estimate_3 >= -(32'sd1 <<< 28) && dc_estimate_3 <= (32'sd1 <<< 28));

  dc_round_in_range :
  assert property (@(posedge clk) disable iff (unchecked)
      dc_round_0 >= -11'sd512 && dc_round_0 <= 11'sd512 &&
      dc_round_3 >= -11'sd512 && dc_round_3 <= 11'sd512);

  // a window never runs past its last word
  window_index_in_range :
  assert property (@(posedge clk) disable iff (unchecked)
      window_enable && !window_restart |-> window_index <= window_last_index);

endmodule

bind dsc_frontend dsc_frontend_chk #(
    .P(P)
) u_dsc_frontend_chk (
    .clk              (clk),
    .rst              (rst),
    .tick             (tick),
    .s_adc_valid      (s_adc_valid),
    .s_adc_first      (s_adc_first),
    .s_adc_epoch      (s_adc_epoch),
    .m_fe_valid       (m_fe_valid),
    .m_fe_first       (m_fe_first),
    .m_fe_epoch       (m_fe_epoch),
    .m_fe_x           (m_fe_x),
    .m_fe_y           (m_fe_y),
    .stat_fe          (stat_fe),
    .evt_stat_done    (evt_stat_done),
    .dc_estimate_0    (g_lane[0].u_dc.estimate_reg),
    .dc_estimate_3    (g_lane[3].u_dc.estimate_reg),
    .dc_round_0       (g_lane[0].u_dc.dq_reg),
    .dc_round_3       (g_lane[3].u_dc.dq_reg),
    .window_enable    (u_window.enable),
    .window_restart   (u_window.restart),
    .window_index     (u_window.index),
    .window_last_index(u_window.last_index)
);
