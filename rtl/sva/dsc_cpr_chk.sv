`include "dsc_defs.vh"

// simulation only: the synthesis front end rejects concurrent assertions
`ifndef SYNTHESIS

module dsc_cpr_chk #(
    parameter P = 160
) (
    input clk,
    input rst,
    input tick,
    input s_foe_valid,
    input s_foe_first,
    input [`DSC_EPOCH_W-1:0] s_foe_epoch,
    input m_cpr_valid,
    input m_cpr_first,
    input [`DSC_EPOCH_W-1:0] m_cpr_epoch,
    input [P*`DSC_EQ_W-1:0] m_cpr_x,
    input [P*`DSC_EQ_W-1:0] m_cpr_y,
    input m_ph_valid,
    input [P/2*`DSC_PH_W-1:0] m_ph_x,
    input [P/2*`DSC_PH_W-1:0] m_ph_y,
    input [32*2-1:0] stat_cpr,
    input evt_cpr_slip
);

  localparam NG = P / 8;
  localparam LATENCY = 28 + 2 * ((3 + NG - 1) / NG);

  // properties start after the first reset, because state before it is random
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  // sideband of the input, delayed in word time
  logic [LATENCY-1:0] valid_line;
  logic [LATENCY-1:0] first_line;
  logic [`DSC_EPOCH_W-1:0] epoch_line[LATENCY];
  logic [LATENCY-1:0] filled;

  always_ff @(posedge clk) begin
    if (rst) begin
      valid_line <= '0;
      filled <= '0;
    end else if (tick) begin
      valid_line <= {valid_line[LATENCY-2:0], s_foe_valid};
      filled <= {filled[LATENCY-2:0], 1'b1};
    end
  end

  always_ff @(posedge clk) begin
    if (tick) begin
      first_line <= {first_line[LATENCY-2:0], s_foe_first};
      epoch_line[0] <= s_foe_epoch;
      for (int i = 1; i < LATENCY; i++) epoch_line[i] <= epoch_line[i-1];
    end
  end

  valid_follows_input :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      m_cpr_valid == valid_line[LATENCY-1] && m_ph_valid == m_cpr_valid);

  sideband_follows_input :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      m_cpr_valid && filled[LATENCY-1] |->
          m_cpr_first == first_line[LATENCY-1] && m_cpr_epoch == epoch_line[LATENCY-1]);

  output_holds_between_ticks :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !tick |=> $stable(
      m_cpr_valid
  ) && $stable(
      m_cpr_x
  ) && $stable(
      m_cpr_y
  ) && $stable(
      m_ph_x
  ) && $stable(
      m_ph_y
  ) && $stable(
      stat_cpr
  ));

  phase_on_quarter_steps :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      m_ph_valid |-> m_ph_x[1:0] == 2'b00 && m_ph_y[1:0] == 2'b00);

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

  no_valid_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) rst |=> !m_cpr_valid && !evt_cpr_slip);

endmodule

bind dsc_cpr dsc_cpr_chk #(
    .P(P)
) u_dsc_cpr_chk (
    .clk         (clk),
    .rst         (rst),
    .tick        (tick),
    .s_foe_valid (s_foe_valid),
    .s_foe_first (s_foe_first),
    .s_foe_epoch (s_foe_epoch),
    .m_cpr_valid (m_cpr_valid),
    .m_cpr_first (m_cpr_first),
    .m_cpr_epoch (m_cpr_epoch),
    .m_cpr_x     (m_cpr_x),
    .m_cpr_y     (m_cpr_y),
    .m_ph_valid  (m_ph_valid),
    .m_ph_x      (m_ph_x),
    .m_ph_y      (m_ph_y),
    .stat_cpr    (stat_cpr),
    .evt_cpr_slip(evt_cpr_slip)
);

`endif
