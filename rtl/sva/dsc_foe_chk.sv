`include "dsc_defs.vh"

// simulation only: the synthesis front end rejects concurrent assertions
`ifndef SYNTHESIS

module dsc_foe_chk #(
    parameter P = 160
) (
    input clk,
    input rst,
    input tick,
    input s_eq_valid,
    input s_eq_first,
    input [`DSC_EPOCH_W-1:0] s_eq_epoch,
    input m_foe_valid,
    input m_foe_first,
    input [`DSC_EPOCH_W-1:0] m_foe_epoch,
    input [P*`DSC_EQ_W-1:0] m_foe_x,
    input [P*`DSC_EQ_W-1:0] m_foe_y,
    input [19:0] m_foe_nco,
    input [19:0] m_foe_freq,
    input [32*2-1:0] stat_foe
);

  localparam LATENCY = 7;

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
      valid_line <= {valid_line[LATENCY-2:0], s_eq_valid};
      filled <= {filled[LATENCY-2:0], 1'b1};
    end
  end

  always_ff @(posedge clk) begin
    if (tick) begin
      first_line <= {first_line[LATENCY-2:0], s_eq_first};
      epoch_line[0] <= s_eq_epoch;
      for (int i = 1; i < LATENCY; i++) epoch_line[i] <= epoch_line[i-1];
    end
  end

  valid_follows_input :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) m_foe_valid == valid_line[LATENCY-1]);

  sideband_follows_input :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      m_foe_valid && filled[LATENCY-1] |->
          m_foe_first == first_line[LATENCY-1] && m_foe_epoch == epoch_line[LATENCY-1]);

  output_holds_between_ticks :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !tick |=> $stable(
      m_foe_valid
  ) && $stable(
      m_foe_first
  ) && $stable(
      m_foe_epoch
  ) && $stable(
      m_foe_x
  ) && $stable(
      m_foe_y
  ) && $stable(
      m_foe_nco
  ) && $stable(
      m_foe_freq
  ));

  status_holds_between_ticks :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !tick |=> $stable(stat_foe));

  reserved_status_bits_zero :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      stat_foe[30:20] == '0 && stat_foe[63:52] == '0);

  no_valid_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) rst |=> !m_foe_valid);

endmodule

bind dsc_foe dsc_foe_chk #(
    .P(P)
) u_dsc_foe_chk (
    .clk        (clk),
    .rst        (rst),
    .tick       (tick),
    .s_eq_valid (s_eq_valid),
    .s_eq_first (s_eq_first),
    .s_eq_epoch (s_eq_epoch),
    .m_foe_valid(m_foe_valid),
    .m_foe_first(m_foe_first),
    .m_foe_epoch(m_foe_epoch),
    .m_foe_x    (m_foe_x),
    .m_foe_y    (m_foe_y),
    .m_foe_nco  (m_foe_nco),
    .m_foe_freq (m_foe_freq),
    .stat_foe   (stat_foe)
);

`endif
