`include "dsc_defs.vh"

// simulation only: the synthesis front end rejects concurrent assertions
`ifndef SYNTHESIS

module dsc_mimo_chk #(
    parameter P = 160
) (
    input clk,
    input rst,
    input tick,
    input s_cd_valid,
    input s_cd_first,
    input [`DSC_EPOCH_W-1:0] s_cd_epoch,
    input m_eq_valid,
    input m_eq_first,
    input [`DSC_EPOCH_W-1:0] m_eq_epoch,
    input [P*`DSC_EQ_W-1:0] m_eq_x,
    input [P*`DSC_EQ_W-1:0] m_eq_y
);

  localparam LATENCY = 6;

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
      valid_line <= {valid_line[LATENCY-2:0], s_cd_valid};
      filled <= {filled[LATENCY-2:0], 1'b1};
    end
  end

  always_ff @(posedge clk) begin
    if (tick) begin
      first_line <= {first_line[LATENCY-2:0], s_cd_first};
      epoch_line[0] <= s_cd_epoch;
      for (int i = 1; i < LATENCY; i++) epoch_line[i] <= epoch_line[i-1];
    end
  end

  valid_follows_input :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) m_eq_valid == valid_line[LATENCY-1]);

  sideband_follows_input :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      m_eq_valid && filled[LATENCY-1] |->
          m_eq_first == first_line[LATENCY-1] && m_eq_epoch == epoch_line[LATENCY-1]);

  output_holds_between_ticks :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !tick |=> $stable(
      m_eq_valid
  ) && $stable(
      m_eq_first
  ) && $stable(
      m_eq_epoch
  ) && $stable(
      m_eq_x
  ) && $stable(
      m_eq_y
  ));

  no_valid_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) rst |=> !m_eq_valid);

endmodule

bind dsc_mimo dsc_mimo_chk #(
    .P(P)
) u_dsc_mimo_chk (
    .clk       (clk),
    .rst       (rst),
    .tick      (tick),
    .s_cd_valid(s_cd_valid),
    .s_cd_first(s_cd_first),
    .s_cd_epoch(s_cd_epoch),
    .m_eq_valid(m_eq_valid),
    .m_eq_first(m_eq_first),
    .m_eq_epoch(m_eq_epoch),
    .m_eq_x    (m_eq_x),
    .m_eq_y    (m_eq_y)
);

`endif
