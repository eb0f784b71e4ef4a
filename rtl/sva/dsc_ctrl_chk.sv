`include "dsc_defs.vh"
`include "dsc_regs.vh"

// simulation only: the synthesis front end rejects concurrent assertions
`ifndef SYNTHESIS

module dsc_ctrl_chk #(
    parameter P = 160,
    parameter N = 2048
) (
    input                       clk,
    input                       rst,
    input                       s_apb_psel,
    input                       s_apb_penable,
    input                       s_apb_pwrite,
    input [    `DSC_APB_AW-1:0] s_apb_paddr,
    input [               31:0] s_apb_prdata,
    input                       s_apb_pready,
    input                       s_apb_pslverr,
    input                       irq,
    input                       srst,
    input                       root_tick,
    input                       root_rst,
    input                       root_first,
    input [   `DSC_EPOCH_W-1:0] root_epoch,
    input [32*`DSC_NUM_CFG-1:0] cfg_committed,
    input [   `DSC_NUM_EVT-1:0] events,
    input                       ctrl_srst_reg,
    input                       pending_reg,
    input                       busy_reg,
    input                       srst_applied_reg,
    input [   `DSC_EPOCH_W-1:0] epoch_reg,
    input [               31:0] commit_block_reg,
    input [                3:0] pos_reg,
    input [   `DSC_NUM_EVT-1:0] irq_status_reg,
    input [   `DSC_NUM_EVT-1:0] irq_enable_reg,
    input [                1:0] settle_reg,
    input [   `DSC_NUM_CFG-1:0] cfg_mapped,
    input [32*`DSC_NUM_CFG-1:0] shadow_words,
    input                       latch_take,
    input                       commit_accept,
    input                       commit_load,
    input                       tracker_clear,
    input                       done_hit
);

  /* verilator lint_off UNUSEDPARAM */
  `include "dsc_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NUM_CFG = `DSC_NUM_CFG;
  localparam NUM_EVT = `DSC_NUM_EVT;
  localparam [3:0] LATCH_WORD = LATCH_POS[3:0];
  localparam [NUM_EVT-1:0] EVT_MASK = `DSC_EVT_MASK;

  // bit 0 of events is replaced by the tracker's own done
  wire [NUM_EVT-1:0] unit_events = events & EVT_MASK & {{(NUM_EVT - 1) {1'b1}}, 1'b0};

  wire access = s_apb_psel & s_apb_penable & s_apb_pready;
  wire addr_misaligned = s_apb_paddr[1:0] != 2'b00;
  wire addr_commit = s_apb_paddr == `DSC_ADDR_COMMIT;
  wire addr_datapath = (s_apb_paddr == `DSC_ADDR_HOP_COUNT) || (s_apb_paddr[11:8] == 4'h2);
  wire addr_read_only = (s_apb_paddr == `DSC_ADDR_ID) || (s_apb_paddr == `DSC_ADDR_CONFIG) ||
      (s_apb_paddr == `DSC_ADDR_STATUS) || (s_apb_paddr == `DSC_ADDR_COMMIT_BLOCK) ||
      (s_apb_paddr == `DSC_ADDR_EPOCH) || addr_datapath;
  wire addr_outside = s_apb_paddr[11:8] > 4'h2;

  // apb slave
  a_pready_follows_rst :
  assert property (@(posedge clk) s_apb_pready == !rst);

  a_pslverr_in_access :
  assert property (@(posedge clk) s_apb_pslverr |-> access);

  a_error_read_zero :
  assert property (@(posedge clk) disable iff (rst)
    access && !s_apb_pwrite && s_apb_pslverr |-> s_apb_prdata == 32'd0);

  a_error_write_no_effect :
  assert property (@(posedge clk) disable iff (rst)
    access && s_apb_pwrite && s_apb_pslverr |=>
      $stable(
      shadow_words
  ) && $stable(
      ctrl_srst_reg
  ) && $stable(
      irq_enable_reg
  ));

  a_error_commit_refused :
  assert property (@(posedge clk) disable iff (rst)
    access && s_apb_pwrite && s_apb_pslverr |-> !commit_accept);

  a_error_misaligned :
  assert property (@(posedge clk) disable iff (rst)
    access && (addr_misaligned || addr_outside) |-> s_apb_pslverr);

  a_error_read_only :
  assert property (@(posedge clk) disable iff (rst)
    access && s_apb_pwrite && addr_read_only |-> s_apb_pslverr);

  a_error_datapath_in_srst :
  assert property (@(posedge clk) disable iff (rst)
    access && addr_datapath && ctrl_srst_reg |-> s_apb_pslverr);

  a_error_commit_pending :
  assert property (@(posedge clk) disable iff (rst)
    access && s_apb_pwrite && addr_commit && (pending_reg || ctrl_srst_reg) |-> s_apb_pslverr);

  // the read path samples the address in the setup cycle, so it must hold through the access
  a_master_setup_first :
  assert property (@(posedge clk) disable iff (rst) s_apb_psel && s_apb_penable && !$past(
      rst
  ) |-> $past(
      s_apb_psel
  ) && $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ));

  // commit tracker
  a_latch_when_free :
  assert property (@(posedge clk) disable iff (rst)
    latch_take |-> root_tick && !busy_reg && settle_reg == 2'd0 && pos_reg == LATCH_WORD);

  a_busy_set_by_latch :
  assert property (@(posedge clk) disable iff (rst) !busy_reg && !latch_take |=> !busy_reg);

  a_busy_held_until_done :
  assert property (@(posedge clk) disable iff (rst)
    busy_reg && !done_hit && !tracker_clear |=> busy_reg);

  a_done_only_busy :
  assert property (@(posedge clk) disable iff (rst) done_hit |-> busy_reg && !latch_take);

  a_committed_frozen_busy :
  assert property (@(posedge clk) disable iff (rst) busy_reg && !tracker_clear |=> $stable(
      cfg_committed
  ));

  a_committed_by_load :
  assert property (@(posedge clk) disable iff (rst) !commit_load |=> $stable(cfg_committed));

  a_pending_held :
  assert property (@(posedge clk) disable iff (rst)
    pending_reg && !latch_take && !tracker_clear |=> pending_reg);

  a_commit_pends :
  assert property (@(posedge clk) disable iff (rst)
    commit_accept && !latch_take |=> pending_reg && !srst_applied_reg);

  a_applied_not_pending :
  assert property (@(posedge clk) disable iff (rst) !(srst_applied_reg && pending_reg));

  a_clear_idles_tracker :
  assert property (@(posedge clk) disable iff (rst)
    tracker_clear |=> !busy_reg && epoch_reg == 0 && commit_block_reg == 32'd0 && settle_reg == 2'd0);

  a_clear_applies_pending :
  assert property (@(posedge clk) disable iff (rst)
    tracker_clear && pending_reg |=> !pending_reg && srst_applied_reg);

  a_epoch_by_latch :
  assert property (@(posedge clk) disable iff (rst) !latch_take && !tracker_clear |=> $stable(
      epoch_reg
  ));

  a_epoch_step :
  assert property (@(posedge clk) disable iff (rst) latch_take |=> epoch_reg == $past(
      epoch_reg
  ) + 1'b1);

  a_settle_range :
  assert property (@(posedge clk) disable iff (rst) settle_reg <= 2'd2);

  // root word counter
  a_position_range :
  assert property (@(posedge clk) disable iff (rst) pos_reg < 4'd10);

  a_root_reset :
  assert property (@(posedge clk) disable iff (rst) root_rst |=> pos_reg == 4'd0 && !busy_reg);

  a_position_step :
  assert property (@(posedge clk) disable iff (rst) root_tick && !root_rst |=> pos_reg == ($past(
      pos_reg
  ) == 4'd9 ? 4'd0 : $past(
      pos_reg
  ) + 4'd1));

  a_root_sideband :
  assert property (@(posedge clk) disable iff (rst)
    root_tick && !tracker_clear |=>
      root_first == ($past(
      pos_reg
  ) == 4'd0) && root_epoch == epoch_reg);

  a_srst_output :
  assert property (@(posedge clk) srst == ctrl_srst_reg);

  // interrupt
  a_irq_level :
  assert property (@(posedge clk) disable iff (rst) irq == |(irq_status_reg & irq_enable_reg));

  a_irq_reserved :
  assert property (@(posedge clk) disable iff (rst)
    ((irq_status_reg | irq_enable_reg) & ~EVT_MASK) == {NUM_EVT{1'b0}});

  a_event_sets_status :
  assert property (@(posedge clk) disable iff (rst) unit_events != 0 |=> (irq_status_reg & $past(
      unit_events
  )) == $past(
      unit_events
  ));

  a_done_sets_status :
  assert property (@(posedge clk) disable iff (rst) done_hit |=> irq_status_reg[0] && !busy_reg);

  // unmapped shadow words stay zero on the committed bus
  genvar word;
  generate
    for (word = 0; word < NUM_CFG; word = word + 1) begin : g_word
      a_unmapped_zero :
      assert property (@(posedge clk) disable iff (rst)
        !cfg_mapped[word] |-> cfg_committed[32*word+:32] == 32'd0);
    end
  endgenerate

endmodule

bind dsc_ctrl dsc_ctrl_chk #(
    .P(P),
    .N(N)
) u_dsc_ctrl_chk (.*);

`endif
