`include "dsc_defs.vh"
`include "dsc_regs.vh"

// simulation only: the synthesis front end rejects concurrent assertions
`ifndef SYNTHESIS

module dsc_ctrl_chk #(
    parameter P = 160,
    parameter N = 2048
) (
    input                        clk,
    input                        rst,
    input                        s_apb_psel,
    input                        s_apb_penable,
    input                        s_apb_pwrite,
    input [     `DSC_APB_AW-1:0] s_apb_paddr,
    input [                31:0] s_apb_pwdata,
    input [                31:0] s_apb_prdata,
    input                        s_apb_pready,
    input                        s_apb_pslverr,
    input                        irq,
    input                        srst,
    input                        root_tick,
    input                        root_rst,
    input                        root_first,
    input [    `DSC_EPOCH_W-1:0] root_epoch,
    input [ 32*`DSC_NUM_CFG-1:0] cfg_committed,
    input [32*`DSC_NUM_STAT-1:0] stat_words,
    input                        done_tick,
    input                        done_valid,
    input                        done_first,
    input [    `DSC_EPOCH_W-1:0] done_epoch,
    input [    `DSC_NUM_EVT-1:0] events,
    input                        tap_cmd_valid,
    input                        ctrl_srst_reg,
    input                        pending_reg,
    input                        busy_reg,
    input                        srst_applied_reg,
    input [    `DSC_EPOCH_W-1:0] epoch_reg,
    input [                31:0] commit_block_reg,
    input [                 3:0] pos_reg,
    input [    `DSC_NUM_EVT-1:0] irq_status_reg,
    input [    `DSC_NUM_EVT-1:0] irq_enable_reg,
    input [    `DSC_NUM_CFG-1:0] cfg_mapped,
    input [   `DSC_NUM_STAT-1:0] stat_mapped_bits,
    input [ 32*`DSC_NUM_CFG-1:0] shadow_words,
    input [ 32*`DSC_NUM_CFG-1:0] committed_words,
    input                        latch_take,
    input                        commit_accept,
    input                        commit_load,
    input                        tracker_clear,
    input                        release_now,
    input [    `DSC_NUM_OWN-1:0] own_words,
    input [    `DSC_NUM_OWN-1:0] own_words_latch,
    input                        enable_next,
    input [ 32*`DSC_NUM_OWN-1:0] own_value,
    input                        own_in_force,
    input [    `DSC_NUM_OWN-1:0] own_words_reg,
    input                        own_differs_reg,
    input                        firmware_take,
    input                        stat_read_valid,
    input [                 5:0] stat_read_index,
    input                        srst_next,
    input                        write_cfg
);

  /* verilator lint_off UNUSEDPARAM */
  `include "dsc_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NUM_CFG = `DSC_NUM_CFG;
  localparam NUM_EVT = `DSC_NUM_EVT;
  localparam NUM_STAT = `DSC_NUM_STAT;
  localparam [3:0] LATCH_WORD = LATCH_POS[3:0];
  localparam integer LAST_HELD = COMMIT_HOLD - 1;
  localparam [15:0] LAST_HELD_WORD = LAST_HELD[15:0];
  localparam [NUM_EVT-1:0] EVT_MASK = `DSC_EVT_MASK;

  // properties start after the first reset, because state before it is random
  /* verilator lint_off PROCASSINIT */
  reg reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst || !reset_seen);

  // values of the previous cycle
  reg                     rst_last_reg;
  reg                     psel_last_reg;
  reg                     pwrite_last_reg;
  reg  [ `DSC_APB_AW-1:0] paddr_last_reg;
  reg  [            31:0] pwdata_last_reg;
  reg  [  32*NUM_CFG-1:0] shadow_last_reg;
  reg  [ 32*NUM_STAT-1:0] stat_last_reg;
  reg  [  32*NUM_CFG-1:0] committed_last_reg;
  reg                     ctrl_srst_last_reg;
  reg  [     NUM_EVT-1:0] irq_enable_last_reg;
  reg  [     NUM_EVT-1:0] unit_events_last_reg;
  reg  [`DSC_EPOCH_W-1:0] epoch_last_reg;
  reg  [             3:0] pos_last_reg;
  reg                     latch_last_reg;
  reg  [`DSC_NUM_OWN-1:0] own_words_last_reg;
  reg  [`DSC_NUM_OWN-1:0] own_copy_last_reg;
  reg                     pending_last_reg;

  // bit 0 of events is replaced by the tracker's own release
  wire [     NUM_EVT-1:0] unit_events = events & EVT_MASK & {{(NUM_EVT - 1) {1'b1}}, 1'b0};

  always @(posedge clk) begin
    rst_last_reg         <= rst;
    psel_last_reg        <= s_apb_psel;
    pwrite_last_reg      <= s_apb_pwrite;
    paddr_last_reg       <= s_apb_paddr;
    pwdata_last_reg      <= s_apb_pwdata;
    shadow_last_reg      <= shadow_words;
    stat_last_reg        <= stat_words;
    committed_last_reg   <= cfg_committed;
    ctrl_srst_last_reg   <= ctrl_srst_reg;
    irq_enable_last_reg  <= irq_enable_reg;
    unit_events_last_reg <= unit_events;
    epoch_last_reg       <= epoch_reg;
    pos_last_reg         <= pos_reg;
    latch_last_reg       <= latch_take;
    own_words_last_reg   <= own_words_latch;
    own_copy_last_reg    <= own_words_reg;
    pending_last_reg     <= pending_reg;
  end

  wire [31:0] shadow_written = shadow_words[32*paddr_last_reg[7:2]+:32];

  // address classes
  wire access = s_apb_psel & s_apb_penable & s_apb_pready;
  wire write_done = access & s_apb_pwrite & ~s_apb_pslverr;
  wire [3:0] window = s_apb_paddr[11:8];
  wire addr_misaligned = s_apb_paddr[1:0] != 2'b00;
  wire addr_outside = window > 4'h3;
  wire addr_commit = s_apb_paddr == `DSC_ADDR_COMMIT;
  wire addr_tap_cmd = s_apb_paddr == `DSC_ADDR_EQ_TAP_CMD;
  wire addr_hop = s_apb_paddr == `DSC_ADDR_HOP_COUNT;
  wire addr_datapath = addr_hop | (window == 4'h2) | (window == 4'h3);
  wire addr_read_only = (s_apb_paddr == `DSC_ADDR_ID) | (s_apb_paddr == `DSC_ADDR_CONFIG) |
      (s_apb_paddr == `DSC_ADDR_STATUS) | (s_apb_paddr == `DSC_ADDR_COMMIT_BLOCK) |
      (s_apb_paddr == `DSC_ADDR_EPOCH) | addr_hop | (window == 4'h2) |
      (s_apb_paddr == `DSC_ADDR_EQ_TAP_RRE) | (s_apb_paddr == `DSC_ADDR_EQ_TAP_RIM);
  wire go = s_apb_pwdata[`DSC_COMMIT_GO];
  wire tap_busy = stat_words[32*`DSC_STAT_EQ_STATUS+`DSC_EQ_STATUS_TAP_BUSY];

  // cycles since the last rst cycle or the access cycle of the write that clears SRST, saturating
  localparam [2:0] SINCE_FAR = 3'd7;
  reg [2:0] since_release_reg;
  wire       srst_cleared = write_done & (s_apb_paddr == `DSC_ADDR_CTRL) &
      ~s_apb_pwdata[`DSC_CTRL_SRST] & ctrl_srst_reg;
  wire dp_stat_mapped = stat_mapped_bits[s_apb_paddr[7:2]] & ~addr_misaligned;
  wire       addr_dp_mapped = addr_hop | ((window == 4'h2) && dp_stat_mapped) |
      ((window == 4'h3) && s_apb_paddr[7:2] <= 6'd5 && !addr_misaligned);
  wire wait_state = s_apb_psel & s_apb_penable & ~s_apb_pready & ~rst;
  wire release_window = since_release_reg == 3'd1 || since_release_reg == 3'd2 ||
      since_release_reg == 3'd3;

  always @(posedge clk) begin
    if (rst || srst_cleared) begin
      since_release_reg <= 3'd1;
    end else if (since_release_reg != SINCE_FAR) begin
      since_release_reg <= since_release_reg + 3'd1;
    end
  end

  // apb slave
  a_pready_low_in_rst :
  assert property (disable iff (1'b0) rst |-> !s_apb_pready);

  a_pready_outside_access :
  assert property (!(s_apb_psel && s_apb_penable) |-> s_apb_pready);

  // only a transfer sampled in a rst cycle can wait in the first cycle after a release
  a_wait_only_after_reset :
  assert property (wait_state |-> addr_dp_mapped && (since_release_reg == 3'd2 ||
      since_release_reg == 3'd3 || (since_release_reg == 3'd1 && rst_last_reg)));

  // the unit level leaves either reset three cycles after the last rst cycle or the write that
  // clears SRST, and no dp access may complete with read data taken before then
  a_dp_not_stale :
  assert property (access && addr_dp_mapped |-> !release_window);

  // dp transfer held through rst or set up in its last cycle
  a_dp_three_waits :
  assert property (s_apb_psel && s_apb_penable && rst_last_reg && psel_last_reg && addr_dp_mapped |->
      !s_apb_pready ##1 !s_apb_pready ##1 !s_apb_pready ##1 s_apb_pready);

  a_dp_two_waits :
  assert property (s_apb_psel && !s_apb_penable && addr_dp_mapped && since_release_reg == 3'd1 |=>
      !s_apb_pready ##1 !s_apb_pready ##1 s_apb_pready);

  a_dp_one_wait :
  assert property (s_apb_psel && !s_apb_penable && addr_dp_mapped && since_release_reg == 3'd2 |=>
      !s_apb_pready ##1 s_apb_pready);

  a_id_value :
  assert property (access && !s_apb_pwrite && s_apb_paddr == `DSC_ADDR_ID |->
      !s_apb_pslverr && s_apb_prdata == `DSC_ID_VALUE);

  a_pslverr_in_access :
  assert property (disable iff (1'b0) s_apb_pslverr |-> access);

  // the read path samples the address in the setup cycle, so it must hold through the access
  a_master_setup_first :
  assert property (s_apb_psel && s_apb_penable && !rst_last_reg |->
      psel_last_reg && s_apb_paddr == paddr_last_reg && s_apb_pwrite == pwrite_last_reg);

  // reads return the word as it was in the setup cycle
  wire read_done = access & ~s_apb_pwrite & ~s_apb_pslverr & ~rst_last_reg;
  wire [5:0] addr_index = s_apb_paddr[7:2];

  a_read_shadow :
  assert property (read_done && window == 4'h1 |->
      s_apb_prdata == shadow_last_reg[32*addr_index+:32]);

  a_read_status :
  assert property (read_done && window == 4'h2 |-> s_apb_prdata == stat_last_reg[32*addr_index+:32]);

  a_error_read_zero :
  assert property (access && !s_apb_pwrite && s_apb_pslverr |-> s_apb_prdata == 32'd0);

  a_error_write_shadow :
  assert property (access && s_apb_pwrite && s_apb_pslverr |=> shadow_words == shadow_last_reg);

  a_error_write_ctrl :
  assert property (access && s_apb_pwrite && s_apb_pslverr |=> ctrl_srst_reg == ctrl_srst_last_reg);

  a_error_write_enable :
  assert property (access && s_apb_pwrite && s_apb_pslverr |=>
      irq_enable_reg == irq_enable_last_reg);

  a_error_write_commit :
  assert property (access && s_apb_pwrite && s_apb_pslverr |-> !commit_accept);

  a_error_address :
  assert property (access && (addr_misaligned || addr_outside) |-> s_apb_pslverr);

  a_error_read_only :
  assert property (access && s_apb_pwrite && addr_read_only |-> s_apb_pslverr);

  a_error_datapath_in_srst :
  assert property (access && addr_datapath && ctrl_srst_reg |-> s_apb_pslverr);

  a_error_commit_pending :
  assert property (access && s_apb_pwrite && addr_commit && go && (pending_reg || ctrl_srst_reg) |->
      s_apb_pslverr);

  a_commit_zero_no_error :
  assert property (access && s_apb_pwrite && addr_commit && !go |-> !s_apb_pslverr);

  a_shadow_write_masked :
  assert property (write_done && window == 4'h1 |=> (shadow_written & ~pwdata_last_reg) == 32'd0);

  a_irq_enable_write :
  assert property (write_done && s_apb_paddr == `DSC_ADDR_IRQ_ENABLE |=>
      irq_enable_reg == (pwdata_last_reg[NUM_EVT-1:0] & EVT_MASK));

  // equalizer tap commands
  a_tap_cmd_pulse :
  assert property (tap_cmd_valid |=> !tap_cmd_valid);

  a_tap_cmd_busy_refused :
  assert property (access && s_apb_pwrite && addr_tap_cmd && tap_busy |->
      s_apb_pslverr ##1 !tap_cmd_valid);

  a_tap_cmd_from_write :
  assert property (!(write_done && addr_tap_cmd && s_apb_pwdata[2:0] != 3'd0) |=> !tap_cmd_valid);

  a_tap_cmd_issued :
  assert property (write_done && addr_tap_cmd && s_apb_pwdata[2:0] != 3'd0 |=> tap_cmd_valid);

  // commit tracker
  reg         done_seen_reg;
  reg  [15:0] words_in_flight_reg;
  wire        done_now = busy_reg & done_tick & done_valid & done_first & (done_epoch == epoch_reg);

  always @(posedge clk) begin
    if (rst || tracker_clear || latch_take) begin
      done_seen_reg <= 1'b0;
    end else if (done_now) begin
      done_seen_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst || tracker_clear || latch_take) begin
      words_in_flight_reg <= 16'd0;
    end else if (busy_reg && root_tick) begin
      words_in_flight_reg <= words_in_flight_reg + 16'd1;
    end
  end

  a_latch_when_free :
  assert property (latch_take |-> root_tick && (!busy_reg || release_now) && pos_reg == LATCH_WORD);

  a_busy_set_by_latch :
  assert property (!busy_reg && !latch_take |=> !busy_reg);

  a_busy_held_until_release :
  assert property (busy_reg && !release_now && !tracker_clear |=> busy_reg);

  a_release_only_busy :
  assert property (release_now |-> busy_reg && root_tick);

  a_release_after_hold :
  assert property (busy_reg && root_tick && !tracker_clear |->
      release_now == (words_in_flight_reg == LAST_HELD_WORD));

  // the release is counted in root words, so the last unit must have loaded the commit by then
  a_loaded_before_release :
  assert property (release_now |-> done_seen_reg || done_now);

  a_committed_frozen_busy :
  assert property (busy_reg && !release_now && !tracker_clear |=>
      cfg_committed == committed_last_reg);

  a_committed_by_load :
  assert property (!commit_load |=> cfg_committed == committed_last_reg);

  a_pending_held :
  assert property (pending_reg && !latch_take && !tracker_clear |=> pending_reg);

  a_commit_pends :
  assert property (commit_accept && !latch_take |=> pending_reg && !srst_applied_reg);

  a_applied_not_pending :
  assert property (!(srst_applied_reg && pending_reg));

  a_clear_idles_tracker :
  assert property (tracker_clear |=> !busy_reg && epoch_reg == 0 && commit_block_reg == 32'd0);

  a_clear_applies_pending :
  assert property (tracker_clear && pending_reg |=> !pending_reg && srst_applied_reg);

  a_epoch_by_latch :
  assert property (!latch_take && !tracker_clear |=> epoch_reg == epoch_last_reg);

  a_epoch_step :
  assert property (latch_take |=> epoch_reg == epoch_last_reg + 1'b1);

  // owned fields
  a_own_copy_by_latch :
  assert property (!latch_take && !tracker_clear |=> own_words_reg == own_copy_last_reg);

  a_own_copy_taken :
  assert property (latch_take && !tracker_clear |=> own_words_reg == own_words_last_reg);

  // a reset leaves only the scale gate of a sequencer enabled in the committed set
  a_own_clear :
  assert property (tracker_clear |=> own_words_reg == ($past(
      enable_next
  ) ? (`DSC_NUM_OWN'(1) << `DSC_OWN_DEMAP_SCALE) : '0));

  a_own_gate_scale_only :
  assert property (own_words == 0 |-> (own_words_latch & ~(`DSC_NUM_OWN'(1) << `DSC_OWN_DEMAP_SCALE)) == 0);

  a_own_latch_when_free :
  assert property (latch_take && !firmware_take |-> own_differs_reg && !pending_reg);

  a_own_keeps_pending :
  assert property (latch_take && !firmware_take |=> !pending_reg);

  a_in_force_output :
  assert property (disable iff (1'b0) own_in_force == !own_differs_reg);

  // read side effects
  a_read_strobe_setup :
  assert property (disable iff (1'b0) stat_read_valid |->
      s_apb_psel && (!s_apb_penable || !s_apb_pready) && !s_apb_pwrite && !rst &&
      window == 4'h2 && stat_read_index == s_apb_paddr[7:2]);

  a_read_strobe_completes :
  assert property (stat_read_valid |=> access && !s_apb_pslverr);

  // root word counter
  a_position_range :
  assert property (pos_reg < 4'd10);

  a_root_reset :
  assert property (root_rst |=> pos_reg == 4'd0 && !busy_reg);

  a_position_step :
  assert property (root_tick && !root_rst |=>
      pos_reg == (pos_last_reg == 4'd9 ? 4'd0 : pos_last_reg + 4'd1));

  a_root_sideband :
  assert property (root_tick && !tracker_clear |=>
      root_first == (pos_last_reg == 4'd0) && root_epoch == epoch_reg);

  a_srst_output :
  assert property (disable iff (1'b0) srst == ctrl_srst_reg);

  // interrupt
  a_irq_level :
  assert property (irq == |(irq_status_reg & irq_enable_reg));

  a_irq_reserved :
  assert property (((irq_status_reg | irq_enable_reg) & ~EVT_MASK) == {NUM_EVT{1'b0}});

  a_event_sets_status :
  assert property (unit_events != 0 |=>
      (irq_status_reg & unit_events_last_reg) == unit_events_last_reg);

  a_release_sets_status :
  assert property (release_now |=> irq_status_reg[0] && busy_reg == latch_last_reg);

  // unmapped shadow words stay zero on the committed bus
  genvar word;
  generate
    for (word = 0; word < NUM_CFG; word = word + 1) begin : g_word
      a_unmapped_zero :
      assert property (!cfg_mapped[word] |-> cfg_committed[32*word+:32] == 32'd0);
    end
  endgenerate

  // levels in use
  localparam integer FORMAT_BIT = 32 * `DSC_CFG_DEMAP_CTRL + `DSC_DEMAP_CTRL_FORMAT;
  localparam integer RADIUS_AT = 32 * `DSC_CFG_EQ_CMA_RADIUS;
  localparam integer DD_LEVEL_AT = 32 * `DSC_CFG_EQ_DD_LEVEL;
  localparam integer DEMAP_LEVEL_AT = 32 * `DSC_CFG_DEMAP_LEVEL;

  wire format_in_use = cfg_committed[FORMAT_BIT];
  wire format_last = committed_last_reg[FORMAT_BIT];
  wire [31:0] radius_written = committed_words[RADIUS_AT+:32];
  wire [31:0] dd_level_written = committed_words[DD_LEVEL_AT+:32];
  wire [31:0] demap_level_written = committed_words[DEMAP_LEVEL_AT+:32];
  wire levels_default = radius_written == 0 && dd_level_written == 0 && demap_level_written == 0;

  a_radius_in_use :
  assert property (cfg_committed[RADIUS_AT+:32] == (radius_written != 0 ? radius_written :
      format_in_use ? `DSC_EQ_CMA_RADIUS_16QAM : `DSC_EQ_CMA_RADIUS_QPSK));

  a_dd_level_in_use :
  assert property (cfg_committed[DD_LEVEL_AT+:32] == (dd_level_written != 0 ? dd_level_written :
      format_in_use ? `DSC_EQ_DD_LEVEL_16QAM : `DSC_EQ_DD_LEVEL_QPSK));

  a_demap_level_in_use :
  assert property (cfg_committed[DEMAP_LEVEL_AT+:32] == (demap_level_written != 0 ?
      demap_level_written : format_in_use ? `DSC_DEMAP_LEVEL_16QAM : `DSC_DEMAP_LEVEL_QPSK));

  // test plan cover points

  // root words arrived within the last 16 cycles; kept through a reset
  reg [4:0] quiet_reg;

  always @(posedge clk) begin
    if (root_tick) quiet_reg <= 5'd0;
    else if (!quiet_reg[4]) quiet_reg <= quiet_reg + 5'd1;
  end

  wire traffic = !quiet_reg[4];
  wire apb_setup = s_apb_psel && !s_apb_penable;

  c_hard_reset_in_traffic :
  cover property (disable iff (!reset_seen) rst && !rst_last_reg && traffic);

  c_access_after_hard_reset :
  cover property (rst_last_reg && apb_setup);

  c_soft_reset_in_traffic :
  cover property (ctrl_srst_reg && !ctrl_srst_last_reg && traffic);

  c_access_after_soft_reset :
  cover property (!ctrl_srst_reg && ctrl_srst_last_reg && apb_setup);

  // the write that sets SRST while a commit waits or is in flight
  c_commit_meets_soft_reset :
  cover property (srst_next && !ctrl_srst_reg && (pending_reg || busy_reg));

  c_shadow_write_meets_commit :
  cover property (write_cfg && (pending_reg || busy_reg));

  c_shadow_write_at_latch :
  cover property (write_cfg && latch_take);

  // a commit of the format alone that brings the 16QAM levels
  c_level_default_16qam :
  cover property (format_in_use && !format_last && levels_default);

  c_loss_of_lock_interrupt :
  cover property (irq && irq_status_reg[`DSC_EVT_LOSS_OF_LOCK] && irq_enable_reg[`DSC_EVT_LOSS_OF_LOCK]);

  c_timeout_interrupt :
  cover property (irq && irq_status_reg[`DSC_EVT_SEQ_TIMEOUT] && irq_enable_reg[`DSC_EVT_SEQ_TIMEOUT]);

endmodule

// the state of the tracker and the configuration sets is reached by hierarchical name
bind dsc_ctrl dsc_ctrl_chk #(
    .P(P),
    .N(N)
) u_dsc_ctrl_chk (
    .*,
    .pending_reg     (u_commit.pending_reg),
    .busy_reg        (u_commit.busy_reg),
    .srst_applied_reg(u_commit.srst_applied_reg),
    .epoch_reg       (u_commit.epoch_reg),
    .commit_block_reg(u_commit.commit_block_reg),
    .pos_reg         (u_commit.pos_reg),
    .commit_load     (u_commit.commit_load),
    .firmware_take   (u_commit.firmware_take),
    .cfg_mapped      (u_cfg.cfg_mapped),
    .shadow_words    (u_cfg.shadow_words),
    .committed_words (u_cfg.committed_words),
    .own_words_latch (u_cfg.own_words_latch),
    .enable_next     (u_cfg.enable_next),
    .own_words_reg   (u_cfg.own_words_reg),
    .own_differs_reg (u_cfg.own_differs_reg)
);

`endif
