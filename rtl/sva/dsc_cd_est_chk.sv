`include "dsc_defs.vh"
`include "dsc_acq.vh"

// simulation only: the synthesis front end rejects concurrent assertions
`ifndef SYNTHESIS

module dsc_cd_est_chk (
    input clk,
    input rst,
    input tick,
    input s_tone_valid,
    input [`DSC_BLOCK_W-1:0] s_tone_block,
    input s_start,
    input s_abort,
    input m_req_valid,
    input s_ack_valid,
    input [`DSC_BLOCK_W-1:0] s_ack_block,
    input m_busy,
    input m_done,
    input evt_cdest_done,
    input [4:0] refine_step,
    input dividing,
    input [16:0] offset,
    input [15:0] fine_step
);

  // properties start after the first reset, because state before it is random
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  // outstanding request and the last block whose matrix was taken
  logic outstanding;
  logic block_seen;
  logic [`DSC_BLOCK_W-1:0] last_block;

  always_ff @(posedge clk) begin
    if (rst) begin
      outstanding <= 1'b0;
      block_seen  <= 1'b0;
    end else if (tick) begin
      if (s_start || s_abort || s_ack_valid) outstanding <= 1'b0;
      if (m_req_valid) outstanding <= 1'b1;
      if (s_tone_valid) begin
        block_seen <= 1'b1;
        last_block <= s_tone_block;
      end
    end
  end

  // only the sign of the distance matters
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`DSC_BLOCK_W-1:0] ack_distance = last_block - s_ack_block;
  /* verilator lint_on UNUSEDSIGNAL */
  wire ack_early = ack_distance[`DSC_BLOCK_W-1];

  request_while_busy :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) m_req_valid |-> m_busy);

  one_request_at_a_time :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      tick && m_req_valid |-> !outstanding);

  request_single_interval :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      tick && m_req_valid |=> !m_req_valid);

  ack_only_when_requested :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      tick && s_ack_valid && m_busy && !s_start && !s_abort |-> outstanding);

  ack_before_matrix_of_block :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      tick && s_ack_valid && outstanding && block_seen |-> ack_early);

  done_single_interval :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) tick && m_done |=> !m_done);

  done_ends_busy :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) m_done |-> !m_busy);

  event_single_cycle :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      evt_cdest_done |=> !evt_cdest_done);

  start_sets_busy :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) tick && s_start |=> m_busy);

  // the vertex moves the result by at most one fine step
  vertex_within_step :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      tick && refine_step == 5'd17 |-> offset <= {1'b0, fine_step});

  divide_inside_refinement :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      dividing |-> refine_step >= 5'd8 && refine_step <= 5'd15);

  no_request_while_refining :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      refine_step != 5'd0 |-> !m_req_valid);

  no_request_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen)
      rst |=> !m_req_valid && !m_done && !m_busy && !evt_cdest_done);

endmodule

bind dsc_cd_est dsc_cd_est_chk u_dsc_cd_est_chk (
    .clk           (clk),
    .rst           (rst),
    .tick          (tick),
    .s_tone_valid  (s_tone_valid),
    .s_tone_block  (s_tone_block),
    .s_start       (s_start),
    .s_abort       (s_abort),
    .m_req_valid   (m_req_valid),
    .s_ack_valid   (s_ack_valid),
    .s_ack_block   (s_ack_block),
    .m_busy        (m_busy),
    .m_done        (m_done),
    .evt_cdest_done(evt_cdest_done),
    .refine_step   (refine_step_reg),
    .dividing      (dividing_reg),
    .offset        (offset_reg),
    .fine_step     (fine_step_reg)
);

`endif
