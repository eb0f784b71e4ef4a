`include "dsc_defs.vh"

// simulation only: the synthesis front end rejects concurrent assertions
`ifndef SYNTHESIS

module dsc_cpr_slip_chk #(
    parameter NG = 20
) (
    input             clk,
    input             rst,
    input             tick,
    input             s_valid,
    input [      1:0] state_reg,
    input             m_slip,
    input [     15:0] m_count,
    input [NG*14-1:0] s_phase,
    input             enter,
    input             outside_reg,
    input             slip,
    input             s_next_valid,
    input [     19:0] s_next_freq,
    input [     19:0] freq_last_reg,
    input [     21:0] step_reg,
    input [     21:0] track_reg,
    input [     21:0] slope_reg,
    input [     21:0] track_lowered,
    input [     21:0] slope_lowered,
    input [      6:0] lost_reg,
    input             lost,
    input             slope_high,
    input             slope_low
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

  // frequency feed-forward
  freq_last_only_on_valid_word :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      !$past(rst) && freq_last_reg != $past(freq_last_reg) |-> $past(tick && s_next_valid));

  reset_clears_freq_last :
  assert property (@(posedge clk) disable iff (!reset_seen) $past(rst) |-> freq_last_reg == 20'd0);

  no_step_without_freq_change :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      tick && s_next_freq == freq_last_reg |=> step_reg == 22'd0);

  no_feed_forward_while_seeding :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      state_reg != 2'd2 |-> track_lowered == track_reg && slope_lowered == slope_reg);

  // slope limit and lost-track seed
  slope_within_limit :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      slope_reg[21:17] == 5'd0 || slope_reg[21:17] == 5'h1F);

  lost_count_only_on_valid_word :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      !$past(rst) && lost_reg != $past(lost_reg) |-> $past(tick && s_valid));

  lost_count_needs_outside :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) lost_reg != 7'd0 |-> outside_reg);

  no_slip_at_lost_seed :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) tick && s_valid && lost |-> !slip);

  c_slope_limited :
  cover property (@(posedge clk) disable iff (rst || !reset_seen) tick && s_valid && state_reg == 2'd2 && (slope_high || slope_low));

  c_lost_seed :
  cover property (@(posedge clk) disable iff (rst || !reset_seen) tick && s_valid && lost);

  // groups beyond the slip limit
  logic [NG-1:0] group_far;

  always_comb begin
    for (int m = 0; m < NG; m++) begin
      logic signed [13:0] distance;
      distance = s_phase[m*14+:14] - track_lowered[21:8];
      group_far[m] = distance > 14'sd512 || distance < -14'sd512;
    end
  end

  slip_needs_predicted_group_far :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) slip |-> group_far[NG-1]);

  c_far_group_not_predicted :
  cover property (@(posedge clk) disable iff (rst || !reset_seen)
      tick && s_valid && state_reg == 2'd2 && !outside_reg && |group_far && !group_far[NG-1]);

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
    .clk          (clk),
    .rst          (rst),
    .tick         (tick),
    .s_valid      (s_valid),
    .state_reg    (state_reg),
    .m_slip       (m_slip),
    .m_count      (m_count),
    .s_phase      (s_phase),
    .enter        (enter),
    .outside_reg  (outside_reg),
    .slip         (slip),
    .s_next_valid (s_next_valid),
    .s_next_freq  (s_next_freq),
    .freq_last_reg(freq_last_reg),
    .step_reg     (step_reg),
    .track_reg    (track_reg),
    .slope_reg    (slope_reg),
    .track_lowered(track_lowered),
    .slope_lowered(slope_lowered),
    .lost_reg     (lost_reg),
    .lost         (lost),
    .slope_high   (slope_high),
    .slope_low    (slope_low)
);

`endif
