`include "dsc_defs.vh"

module dsc_ctrl_commit #(
    parameter P = 160,
    parameter N = 2048
) (
    input                     clk,
    input                     rst,
    input                     root_tick,
    input                     root_rst,
    input                     commit_accept,
    input                     srst_next,
    input                     own_differs,
    output                    latch_take,
    output                    firmware_load,
    output                    tracker_clear,
    output                    release_now,
    output                    pending,
    output                    busy,
    output                    srst_applied,
    output [`DSC_EPOCH_W-1:0] epoch,
    output [            31:0] commit_block,
    output [            31:0] word_hop,
    output                    root_first,
    output [`DSC_EPOCH_W-1:0] root_epoch
);

  /* verilator lint_off UNUSEDPARAM */
  `include "dsc_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam EPOCH_W = `DSC_EPOCH_W;
  localparam POS_W = 4;
  localparam HOP_W = 32;
  localparam WORDS_PER_HOP = 10;
  localparam HOLD_W = $clog2(COMMIT_HOLD + 1);
  localparam [HOLD_W-1:0] HOLD_WORDS = COMMIT_HOLD[HOLD_W-1:0];

  localparam [POS_W-1:0] LATCH_WORD = LATCH_POS[POS_W-1:0];
  localparam [POS_W-1:0] LAST_WORD = WORDS_PER_HOP - 1;

  // state
  reg               pending_reg;
  reg               busy_reg;
  reg               srst_applied_reg;
  reg [EPOCH_W-1:0] epoch_reg;
  reg [  HOP_W-1:0] commit_block_reg;
  reg [  POS_W-1:0] pos_reg;
  reg [  HOP_W-1:0] hop_reg;
  reg [  HOP_W-1:0] word_hop_reg;
  reg               root_first_reg;
  reg [EPOCH_W-1:0] root_epoch_reg;
  reg [ HOLD_W-1:0] hold_reg;

  // the tracker clears on the write that sets SRST, ahead of root_rst, so the next read sees it
  assign tracker_clear = root_rst | srst_next;

  // root word counter
  wire last_word = pos_reg == LAST_WORD;
  wire latch_point = root_tick & ~tracker_clear & (pos_reg == LATCH_WORD);

  // commit tracker
  assign release_now = busy_reg & root_tick & ~tracker_clear & (hold_reg == 1);
  assign latch_take = latch_point & (pending_reg | commit_accept | own_differs) &
      (~busy_reg | release_now);
  wire firmware_take = latch_take & (pending_reg | commit_accept);
  wire reset_apply = tracker_clear & pending_reg;
  assign firmware_load = firmware_take | reset_apply;
  // read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire commit_load = latch_take | tracker_clear;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [EPOCH_W-1:0] epoch_next = epoch_reg + 1'b1;

  always @(posedge clk) begin
    if (rst || root_rst) begin
      pos_reg        <= {POS_W{1'b0}};
      hop_reg        <= {HOP_W{1'b0}};
      word_hop_reg   <= {HOP_W{1'b0}};
      root_first_reg <= 1'b0;
      root_epoch_reg <= {EPOCH_W{1'b0}};
    end else if (root_tick) begin
      pos_reg        <= last_word ? {POS_W{1'b0}} : pos_reg + 1'b1;
      hop_reg        <= hop_reg + last_word;
      word_hop_reg   <= hop_reg;
      root_first_reg <= pos_reg == {POS_W{1'b0}};
      root_epoch_reg <= latch_take ? epoch_next : epoch_reg;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      pending_reg <= 1'b0;
    end else if (latch_take) begin
      pending_reg <= 1'b0;
    end else if (commit_accept) begin
      pending_reg <= 1'b1;
    end else if (tracker_clear) begin
      pending_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst || tracker_clear) begin
      busy_reg         <= 1'b0;
      epoch_reg        <= {EPOCH_W{1'b0}};
      commit_block_reg <= {HOP_W{1'b0}};
    end else if (latch_take) begin
      busy_reg         <= 1'b1;
      epoch_reg        <= epoch_next;
      commit_block_reg <= hop_reg + 1'b1;
    end else if (release_now) begin
      busy_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      srst_applied_reg <= 1'b0;
    end else if (reset_apply) begin
      srst_applied_reg <= 1'b1;
    end else if (commit_accept) begin
      srst_applied_reg <= 1'b0;
    end
  end

  // a commit is in flight for a fixed number of root words, counted from its latch point, so
  // its release does not depend on gaps between ADC words
  always @(posedge clk) begin
    if (rst || tracker_clear) begin
      hold_reg <= {HOLD_W{1'b0}};
    end else if (latch_take) begin
      hold_reg <= HOLD_WORDS;
    end else if (busy_reg && root_tick) begin
      hold_reg <= hold_reg - 1'b1;
    end
  end

  assign root_first   = root_first_reg;
  assign root_epoch   = root_epoch_reg;

  assign pending      = pending_reg;
  assign busy         = busy_reg;
  assign srst_applied = srst_applied_reg;
  assign epoch        = epoch_reg;
  assign commit_block = commit_block_reg;
  assign word_hop     = word_hop_reg;

endmodule
