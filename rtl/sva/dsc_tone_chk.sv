`include "dsc_defs.vh"
`include "dsc_acq.vh"

// simulation only: the synthesis front end rejects concurrent assertions
`ifndef SYNTHESIS

module dsc_tone_chk #(
    parameter N = 2048
) (
    input clk,
    input rst,
    input tick,
    input s_spec_valid,
    input [2:0] s_spec_row,
    input [`DSC_EPOCH_W-1:0] s_spec_epoch,
    input s_fwd_valid,
    input [2:0] s_fwd_row,
    input [`DSC_EPOCH_W-1:0] s_fwd_epoch,
    input m_tone_valid,
    input [`DSC_BLOCK_W-1:0] m_tone_block,
    input [`DSC_EPOCH_W-1:0] m_tone_epoch,
    input [`DSC_TONE_MAT_W-1:0] m_tone_narrow,
    input [`DSC_TONE_MAT_W-1:0] m_tone_wide,
    input m_delta_valid,
    input [11:0] m_delta,
    input [32*2-1:0] stat_tone
);

  localparam LATENCY = 6;
  localparam int DELTA_MAX = N / 8 - 1;

  // properties start after the first reset, because state before it is random
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  // expected order of the bin rows and the row 7 line
  logic [2:0] next_row;
  logic [LATENCY-1:0] last_line;
  logic [`DSC_BLOCK_W-1:0] blocks_out;

  function automatic logic [2:0] follow(input logic [2:0] row);
    case (row)
      3'd0: follow = 3'd4;
      3'd4: follow = 3'd2;
      3'd2: follow = 3'd6;
      3'd6: follow = 3'd1;
      3'd1: follow = 3'd5;
      3'd5: follow = 3'd3;
      3'd3: follow = 3'd7;
      default: follow = 3'd0;
    endcase
  endfunction

  always_ff @(posedge clk) begin
    if (rst) begin
      next_row   <= 3'd0;
      last_line  <= '0;
      blocks_out <= '0;
    end else if (tick) begin
      if (s_spec_valid) next_row <= follow(s_spec_row);
      last_line <= {last_line[LATENCY-2:0], s_spec_valid && s_spec_row == 3'd7};
      if (m_tone_valid) blocks_out <= blocks_out + 1'b1;
    end
  end

  // forward rows of the last two ticks, kept through resets because a row
  // taken before a reset of this unit alone can still lead one taken after it
  localparam FWD_W = 4 + `DSC_EPOCH_W;

  logic [FWD_W-1:0] fwd_line[0:1];
  logic [1:0] fwd_filled;

  always_ff @(posedge clk) begin
    if (!reset_seen) fwd_filled <= 2'b00;
    else if (tick) fwd_filled <= {fwd_filled[0], 1'b1};
    if (tick) begin
      fwd_line[0] <= {s_fwd_valid, s_fwd_row, s_fwd_epoch};
      fwd_line[1] <= fwd_line[0];
    end
  end

  forward_row_leads_by_two_ticks :
  assert property (@(posedge clk) disable iff (!reset_seen || !fwd_filled[1])
      tick && s_spec_valid |-> fwd_line[1] == {1'b1, s_spec_row, s_spec_epoch});

  rows_in_order :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      tick && s_spec_valid |-> s_spec_row == next_row);

  matrix_follows_last_row :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      m_tone_valid == last_line[LATENCY-1]);

  blocks_counted :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      m_tone_valid |-> m_tone_block == blocks_out);

  outputs_hold_between_ticks :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !tick |=> $stable(
      m_tone_valid
  ) && $stable(
      m_tone_block
  ) && $stable(
      m_tone_epoch
  ) && $stable(
      m_tone_narrow
  ) && $stable(
      m_tone_wide
  ) && $stable(
      m_delta_valid
  ) && $stable(
      m_delta
  ) && $stable(
      stat_tone
  ));

  delta_single_interval :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      tick && m_delta_valid |=> !m_delta_valid);

  delta_within_limit :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) int'($signed(
      m_delta
  )) <= DELTA_MAX && int'($signed(
      m_delta
  )) >= -DELTA_MAX);

  delta_in_status :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      m_delta_valid |-> stat_tone[11:0] == m_delta && stat_tone[31]);

  no_valid_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen)
      rst |=> !m_tone_valid && !m_delta_valid);

endmodule

bind dsc_tone dsc_tone_chk #(
    .N(N)
) u_dsc_tone_chk (
    .clk          (clk),
    .rst          (rst),
    .tick         (tick),
    .s_spec_valid (s_spec_valid),
    .s_spec_row   (s_spec_row),
    .s_spec_epoch (s_spec_epoch),
    .s_fwd_valid  (s_fwd_valid),
    .s_fwd_row    (s_fwd_row),
    .s_fwd_epoch  (s_fwd_epoch),
    .m_tone_valid (m_tone_valid),
    .m_tone_block (m_tone_block),
    .m_tone_epoch (m_tone_epoch),
    .m_tone_narrow(m_tone_narrow),
    .m_tone_wide  (m_tone_wide),
    .m_delta_valid(m_delta_valid),
    .m_delta      (m_delta),
    .stat_tone    (stat_tone)
);

`endif
