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
    input m_demap_first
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
  ) && $stable(
      m_llr_mode
  ));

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

  wire mode_change = m_llr_valid && mode_seen_reg && m_llr_mode != mode_last_reg;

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
    .clk          (clk),
    .rst          (rst),
    .tick         (tick),
    .m_llr_valid  (m_llr_valid),
    .m_llr_mode   (m_llr_mode),
    .m_llr_data   (m_llr_data),
    .m_demap_valid(m_demap_valid),
    .m_demap_first(m_demap_first)
);

`endif
