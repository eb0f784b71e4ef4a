`include "dsc_defs.vh"

// simulation only: the synthesis front end rejects concurrent assertions
`ifndef SYNTHESIS

module dsc_pipe_chk #(
    parameter LATENCY = 6,
    parameter HOLD_W  = 1
) (
    input                     clk,
    input                     rst,
    input                     tick,
    input                     s_valid,
    input                     s_first,
    input [`DSC_EPOCH_W-1:0] s_epoch,
    input                     m_valid,
    input                     m_first,
    input [`DSC_EPOCH_W-1:0] m_epoch,
    input [       HOLD_W-1:0] m_hold
);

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
      valid_line <= {valid_line[LATENCY-2:0], s_valid};
      filled <= {filled[LATENCY-2:0], 1'b1};
    end
  end

  always_ff @(posedge clk) begin
    if (tick) begin
      first_line <= {first_line[LATENCY-2:0], s_first};
      epoch_line[0] <= s_epoch;
      for (int i = 1; i < LATENCY; i++) epoch_line[i] <= epoch_line[i-1];
    end
  end

  valid_follows_input :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) m_valid == valid_line[LATENCY-1]);

  sideband_follows_input :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      m_valid && filled[LATENCY-1] |->
          m_first == first_line[LATENCY-1] && m_epoch == epoch_line[LATENCY-1]);

  output_holds_between_ticks :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !tick |=> $stable(m_hold));

  no_valid_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) rst |=> !m_valid);

endmodule

`endif
