`include "dsc_defs.vh"

// simulation only: the synthesis front end rejects concurrent assertions
`ifndef SYNTHESIS

module dsc_demap_chk #(
    parameter P = 160
) (
    input clk,
    input rst,
    input tick,
    input m_llr_valid,
    input [1:0] m_llr_mode,
    input [P*4*5-1:0] m_llr_data,
    input m_demap_valid,
    input m_demap_first,
    input [1:0] m_demap_epoch,
    input [31:0] cfg_demap_ctrl
);

  // properties start after the first reset, because state before it is random
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  function automatic logic llr_in_range(input logic [P*4*5-1:0] data);
    llr_in_range = 1'b1;
    for (int i = 0; i < 4 * P; i++) if (data[5*i+:5] == 5'b10000) llr_in_range = 1'b0;
  endfunction

  function automatic logic qpsk_zeros(input logic [P*4*5-1:0] data);
    qpsk_zeros = 1'b1;
    for (int i = 0; i < P; i++) if (data[20*i+10+:10] != '0) qpsk_zeros = 1'b0;
  endfunction

  valid_after_tick :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) m_llr_valid == ($past(
      tick
  ) && m_demap_valid));

  data_holds_between_words :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !m_llr_valid |-> $stable(
      m_llr_data
  ));

  // a reset loads the tag, so it holds only from the cycle after the reset
  mode_holds_between_words :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !m_llr_valid && !$past(
      rst
  ) |-> $stable(
      m_llr_mode
  ));

  mode_loaded_in_reset :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) $past(
      rst
  ) |-> m_llr_mode == {1'b0, $past(
      cfg_demap_ctrl[0]
  )});

  sideband_cleared_in_reset :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) $past(
      rst
  ) |-> !m_demap_first && m_demap_epoch == 2'd0);

  no_minus_sixteen :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) m_llr_valid |-> llr_in_range(
      m_llr_data
  ));

  qpsk_fills_two_llrs :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      m_llr_valid && m_llr_mode == `DSC_MODE_QPSK |-> qpsk_zeros(
      m_llr_data
  ));

  mode_defined :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      m_llr_valid |-> m_llr_mode == `DSC_MODE_QPSK || m_llr_mode == `DSC_MODE_16QAM);

  no_valid_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) rst |=> !m_llr_valid && !m_demap_valid);

  // mode tag of the previous llr word, and a tick gap since the first word of the block
  logic mode_seen_reg;
  logic [1:0] mode_last_reg;
  logic gap_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      mode_seen_reg <= 1'b0;
      gap_reg <= 1'b0;
    end else begin
      if (m_llr_valid) begin
        mode_seen_reg <= 1'b1;
        mode_last_reg <= m_llr_mode;
      end
      if (m_llr_valid && m_demap_first) gap_reg <= 1'b0;
      else if (!tick) gap_reg <= 1'b1;
    end
  end

  wire  mode_change = m_llr_valid && mode_seen_reg && m_llr_mode != mode_last_reg;

  // words of epoch 0 after a reset carry the tag that the reset loaded
  logic after_reset_reg;

  always_ff @(posedge clk) begin
    if (rst) after_reset_reg <= 1'b1;
    else if (m_llr_valid && m_demap_epoch != 2'd0) after_reset_reg <= 1'b0;
  end

  reset_mode_kept_in_epoch_0 :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      m_llr_valid && after_reset_reg && m_demap_epoch == 2'd0 |-> $stable(
      m_llr_mode
  ));

  mode_changes_on_first_word :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) mode_change |-> m_demap_first);

  // test plan cover points: format switches through a commit, with tick gaps in the block before
  c_mode_qpsk_to_16qam :
  cover property (@(posedge clk) disable iff (rst || !reset_seen)
      mode_change && m_llr_mode == `DSC_MODE_16QAM && gap_reg);

  c_mode_16qam_to_qpsk :
  cover property (@(posedge clk) disable iff (rst || !reset_seen)
      mode_change && m_llr_mode == `DSC_MODE_QPSK && gap_reg);

endmodule

bind dsc_demap dsc_demap_chk #(
    .P(P)
) u_dsc_demap_chk (
    .clk           (clk),
    .rst           (rst),
    .tick          (tick),
    .m_llr_valid   (m_llr_valid),
    .m_llr_mode    (m_llr_mode),
    .m_llr_data    (m_llr_data),
    .m_demap_valid (m_demap_valid),
    .m_demap_first (m_demap_first),
    .m_demap_epoch (m_demap_epoch),
    .cfg_demap_ctrl(cfg_demap_ctrl)
);

`endif
