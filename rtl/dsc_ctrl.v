`include "dsc_defs.vh"
`include "dsc_regs.vh"

module dsc_ctrl #(
    parameter P = 160,
    parameter N = 2048
) (
    input                         clk,
    input                         rst,
    input                         s_apb_psel,
    input                         s_apb_penable,
    input                         s_apb_pwrite,
    input  [     `DSC_APB_AW-1:0] s_apb_paddr,
    input  [                31:0] s_apb_pwdata,
    output [                31:0] s_apb_prdata,
    output                        s_apb_pready,
    output                        s_apb_pslverr,
    output                        irq,
    output                        srst,
    input                         root_tick,
    input                         root_rst,
    output                        root_first,
    output [    `DSC_EPOCH_W-1:0] root_epoch,
    output [ 32*`DSC_NUM_CFG-1:0] cfg_committed,
    input                         done_tick,
    input                         done_valid,
    input                         done_first,
    input  [    `DSC_EPOCH_W-1:0] done_epoch,
    input  [32*`DSC_NUM_STAT-1:0] stat_words,
    input  [    `DSC_NUM_EVT-1:0] events,
    output [                 5:0] tap_addr,
    output [                47:0] tap_wdata,
    output                        tap_cmd_valid,
    output [                 2:0] tap_cmd,
    input  [                47:0] tap_rdata,
    input  [    `DSC_NUM_OWN-1:0] own_words,
    input  [ 32*`DSC_NUM_OWN-1:0] own_value,
    output                        own_in_force,
    output                        stat_read_valid,
    output [                 5:0] stat_read_index
);

  /* verilator lint_off UNUSEDPARAM */
  `include "dsc_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NUM_CFG = `DSC_NUM_CFG;
  localparam NUM_STAT = `DSC_NUM_STAT;
  localparam NUM_EVT = `DSC_NUM_EVT;
  localparam EPOCH_W = `DSC_EPOCH_W;
  localparam NUM_OWN = `DSC_NUM_OWN;
  localparam POS_W = 4;
  localparam HOP_W = 32;
  localparam WORDS_PER_HOP = 10;
  localparam HOLD_W = $clog2(COMMIT_HOLD + 1);
  localparam [HOLD_W-1:0] HOLD_WORDS = COMMIT_HOLD[HOLD_W-1:0];

  localparam [POS_W-1:0] LATCH_WORD = LATCH_POS[POS_W-1:0];
  localparam [POS_W-1:0] LAST_WORD = WORDS_PER_HOP - 1;
  localparam [31:0] CONFIG_VALUE = (LOG2N << 16) | P;
  localparam integer CD_SCALE_RATIO = 2048 / N;
  localparam [31:0] CD_SCALE_RESET = `DSC_CD_SCALE_2048 * CD_SCALE_RATIO * CD_SCALE_RATIO;
  localparam [NUM_EVT-1:0] EVT_MASK = `DSC_EVT_MASK;

  // control register word index
  localparam [5:0] REG_ID = 6'd0;
  localparam [5:0] REG_CONFIG = 6'd1;
  localparam [5:0] REG_CTRL = 6'd2;
  localparam [5:0] REG_COMMIT = 6'd3;
  localparam [5:0] REG_STATUS = 6'd4;
  localparam [5:0] REG_COMMIT_BLOCK = 6'd5;
  localparam [5:0] REG_EPOCH = 6'd6;
  localparam [5:0] REG_HOP_COUNT = 6'd7;
  localparam [5:0] REG_IRQ_STATUS = 6'd8;
  localparam [5:0] REG_IRQ_ENABLE = 6'd9;

  // address windows, paddr[11:8]
  localparam [3:0] WIN_CTRL = 4'h0;
  localparam [3:0] WIN_CFG = 4'h1;
  localparam [3:0] WIN_STAT = 4'h2;
  localparam [3:0] WIN_DIRECT = 4'h3;

  // direct datapath access word index
  localparam [5:0] REG_EQ_TAP_ADDR = 6'd0;
  localparam [5:0] REG_EQ_TAP_WRE = 6'd1;
  localparam [5:0] REG_EQ_TAP_WIM = 6'd2;
  localparam [5:0] REG_EQ_TAP_CMD = 6'd3;
  localparam [5:0] REG_EQ_TAP_RRE = 6'd4;
  localparam [5:0] REG_EQ_TAP_RIM = 6'd5;
  localparam TAP_ADDR_W = 6;
  localparam TAP_HALF_W = 24;
  localparam TAP_CMD_W = 3;

  function [31:0] cfg_mask;
    input integer index;
    begin
      case (index)
        `DSC_CFG_FE_CTRL:       cfg_mask = `DSC_FE_CTRL_MASK;
        `DSC_CFG_FE_SKEW:       cfg_mask = `DSC_FE_SKEW_MASK;
        `DSC_CFG_FE_IQ_XA:      cfg_mask = `DSC_FE_IQ_XA_MASK;
        `DSC_CFG_FE_IQ_XB:      cfg_mask = `DSC_FE_IQ_XB_MASK;
        `DSC_CFG_FE_IQ_XC:      cfg_mask = `DSC_FE_IQ_XC_MASK;
        `DSC_CFG_FE_IQ_YA:      cfg_mask = `DSC_FE_IQ_YA_MASK;
        `DSC_CFG_FE_IQ_YB:      cfg_mask = `DSC_FE_IQ_YB_MASK;
        `DSC_CFG_FE_IQ_YC:      cfg_mask = `DSC_FE_IQ_YC_MASK;
        `DSC_CFG_FE_AGC_TARGET: cfg_mask = `DSC_FE_AGC_TARGET_MASK;
        `DSC_CFG_FE_GAIN_X:     cfg_mask = `DSC_FE_GAIN_X_MASK;
        `DSC_CFG_FE_GAIN_Y:     cfg_mask = `DSC_FE_GAIN_Y_MASK;
        `DSC_CFG_FE_STAT_CTRL:  cfg_mask = `DSC_FE_STAT_CTRL_MASK;
        `DSC_CFG_TONE_CTRL:     cfg_mask = `DSC_TONE_CTRL_MASK;
        `DSC_CFG_TIMING_CTRL:   cfg_mask = `DSC_TIMING_CTRL_MASK;
        `DSC_CFG_TIMING_LOCK:   cfg_mask = `DSC_TIMING_LOCK_MASK;
        `DSC_CFG_CDEST_CTRL:    cfg_mask = `DSC_CDEST_CTRL_MASK;
        `DSC_CFG_CDEST_COARSE:  cfg_mask = `DSC_CDEST_COARSE_MASK;
        `DSC_CFG_CDEST_FINE:    cfg_mask = `DSC_CDEST_FINE_MASK;
        `DSC_CFG_CDEST_CENTER:  cfg_mask = `DSC_CDEST_CENTER_MASK;
        `DSC_CFG_MON_CTRL:      cfg_mask = `DSC_MON_CTRL_MASK;
        `DSC_CFG_MON_LLR_GAIN:  cfg_mask = `DSC_MON_LLR_GAIN_MASK;
        `DSC_CFG_SEQ_CTRL:      cfg_mask = `DSC_SEQ_CTRL_MASK;
        `DSC_CFG_SEQ_CD:        cfg_mask = `DSC_SEQ_CD_MASK;
        `DSC_CFG_SEQ_TIMEOUT_A: cfg_mask = `DSC_SEQ_TIMEOUT_A_MASK;
        `DSC_CFG_SEQ_TIMEOUT_B: cfg_mask = `DSC_SEQ_TIMEOUT_B_MASK;
        `DSC_CFG_SEQ_TIMEOUT_C: cfg_mask = `DSC_SEQ_TIMEOUT_C_MASK;
        `DSC_CFG_SEQ_TIMEOUT_D: cfg_mask = `DSC_SEQ_TIMEOUT_D_MASK;
        `DSC_CFG_SEQ_DWELL:     cfg_mask = `DSC_SEQ_DWELL_MASK;
        `DSC_CFG_SEQ_LOCK:      cfg_mask = `DSC_SEQ_LOCK_MASK;
        `DSC_CFG_SEQ_LOL:       cfg_mask = `DSC_SEQ_LOL_MASK;
        `DSC_CFG_CD_VALUE:      cfg_mask = `DSC_CD_VALUE_MASK;
        `DSC_CFG_CD_SCALE:      cfg_mask = `DSC_CD_SCALE_MASK;
        `DSC_CFG_CD_DELTA:      cfg_mask = `DSC_CD_DELTA_MASK;
        `DSC_CFG_EQ_CTRL:       cfg_mask = `DSC_EQ_CTRL_MASK;
        `DSC_CFG_EQ_STEP:       cfg_mask = `DSC_EQ_STEP_MASK;
        `DSC_CFG_EQ_CMA_RADIUS: cfg_mask = `DSC_EQ_CMA_RADIUS_MASK;
        `DSC_CFG_EQ_DD_LEVEL:   cfg_mask = `DSC_EQ_DD_LEVEL_MASK;
        `DSC_CFG_EQ_SING:       cfg_mask = `DSC_EQ_SING_MASK;
        `DSC_CFG_FOE_CTRL:      cfg_mask = `DSC_FOE_CTRL_MASK;
        `DSC_CFG_FOE_NCO:       cfg_mask = `DSC_FOE_NCO_MASK;
        `DSC_CFG_CPR_CTRL:      cfg_mask = `DSC_CPR_CTRL_MASK;
        `DSC_CFG_DEMAP_CTRL:    cfg_mask = `DSC_DEMAP_CTRL_MASK;
        `DSC_CFG_DEMAP_SCALE:   cfg_mask = `DSC_DEMAP_SCALE_MASK;
        `DSC_CFG_DEMAP_LEVEL:   cfg_mask = `DSC_DEMAP_LEVEL_MASK;
        default:                cfg_mask = 32'd0;
      endcase
    end
  endfunction

  function [31:0] cfg_reset;
    input integer index;
    begin
      case (index)
        `DSC_CFG_FE_CTRL: cfg_reset = `DSC_FE_CTRL_RESET;
        `DSC_CFG_FE_SKEW: cfg_reset = `DSC_FE_SKEW_RESET;
        `DSC_CFG_FE_IQ_XA: cfg_reset = `DSC_FE_IQ_XA_RESET;
        `DSC_CFG_FE_IQ_XB: cfg_reset = `DSC_FE_IQ_XB_RESET;
        `DSC_CFG_FE_IQ_XC: cfg_reset = `DSC_FE_IQ_XC_RESET;
        `DSC_CFG_FE_IQ_YA: cfg_reset = `DSC_FE_IQ_YA_RESET;
        `DSC_CFG_FE_IQ_YB: cfg_reset = `DSC_FE_IQ_YB_RESET;
        `DSC_CFG_FE_IQ_YC: cfg_reset = `DSC_FE_IQ_YC_RESET;
        `DSC_CFG_FE_AGC_TARGET: cfg_reset = `DSC_FE_AGC_TARGET_RESET;
        `DSC_CFG_FE_GAIN_X: cfg_reset = `DSC_FE_GAIN_X_RESET;
        `DSC_CFG_FE_GAIN_Y: cfg_reset = `DSC_FE_GAIN_Y_RESET;
        `DSC_CFG_FE_STAT_CTRL: cfg_reset = `DSC_FE_STAT_CTRL_RESET;
        `DSC_CFG_TONE_CTRL:
        cfg_reset = (N == 2048) ? `DSC_TONE_CTRL_RESET_2048 : `DSC_TONE_CTRL_RESET_256;
        `DSC_CFG_TIMING_CTRL:
        cfg_reset = (N == 2048) ? `DSC_TIMING_CTRL_RESET_2048 : `DSC_TIMING_CTRL_RESET_256;
        `DSC_CFG_TIMING_LOCK:
        cfg_reset = (N == 2048) ? `DSC_TIMING_LOCK_RESET_2048 : `DSC_TIMING_LOCK_RESET_256;
        `DSC_CFG_CDEST_CTRL:
        cfg_reset = (N == 2048) ? `DSC_CDEST_CTRL_RESET_2048 : `DSC_CDEST_CTRL_RESET_256;
        `DSC_CFG_CDEST_COARSE:
        cfg_reset = (N == 2048) ? `DSC_CDEST_COARSE_RESET_2048 : `DSC_CDEST_COARSE_RESET_256;
        `DSC_CFG_CDEST_FINE: cfg_reset = `DSC_CDEST_FINE_RESET;
        `DSC_CFG_CDEST_CENTER: cfg_reset = `DSC_CDEST_CENTER_RESET;
        `DSC_CFG_MON_CTRL: cfg_reset = `DSC_MON_CTRL_RESET;
        `DSC_CFG_MON_LLR_GAIN: cfg_reset = `DSC_MON_LLR_GAIN_RESET;
        `DSC_CFG_SEQ_CTRL: cfg_reset = `DSC_SEQ_CTRL_RESET;
        `DSC_CFG_SEQ_CD: cfg_reset = `DSC_SEQ_CD_RESET;
        `DSC_CFG_SEQ_TIMEOUT_A: cfg_reset = `DSC_SEQ_TIMEOUT_A_RESET;
        `DSC_CFG_SEQ_TIMEOUT_B: cfg_reset = `DSC_SEQ_TIMEOUT_B_RESET;
        `DSC_CFG_SEQ_TIMEOUT_C: cfg_reset = `DSC_SEQ_TIMEOUT_C_RESET;
        `DSC_CFG_SEQ_TIMEOUT_D: cfg_reset = `DSC_SEQ_TIMEOUT_D_RESET;
        `DSC_CFG_SEQ_DWELL: cfg_reset = `DSC_SEQ_DWELL_RESET;
        `DSC_CFG_SEQ_LOCK: cfg_reset = `DSC_SEQ_LOCK_RESET;
        `DSC_CFG_SEQ_LOL: cfg_reset = `DSC_SEQ_LOL_RESET;
        `DSC_CFG_CD_VALUE: cfg_reset = `DSC_CD_VALUE_RESET;
        `DSC_CFG_CD_SCALE: cfg_reset = CD_SCALE_RESET;
        `DSC_CFG_CD_DELTA: cfg_reset = `DSC_CD_DELTA_RESET;
        `DSC_CFG_EQ_CTRL: cfg_reset = `DSC_EQ_CTRL_RESET;
        `DSC_CFG_EQ_STEP: cfg_reset = `DSC_EQ_STEP_RESET;
        `DSC_CFG_EQ_CMA_RADIUS: cfg_reset = `DSC_EQ_CMA_RADIUS_RESET;
        `DSC_CFG_EQ_DD_LEVEL: cfg_reset = `DSC_EQ_DD_LEVEL_RESET;
        `DSC_CFG_EQ_SING: cfg_reset = `DSC_EQ_SING_RESET;
        `DSC_CFG_FOE_CTRL: cfg_reset = `DSC_FOE_CTRL_RESET;
        `DSC_CFG_FOE_NCO: cfg_reset = `DSC_FOE_NCO_RESET;
        `DSC_CFG_CPR_CTRL: cfg_reset = `DSC_CPR_CTRL_RESET;
        `DSC_CFG_DEMAP_CTRL: cfg_reset = `DSC_DEMAP_CTRL_RESET;
        `DSC_CFG_DEMAP_SCALE: cfg_reset = `DSC_DEMAP_SCALE_RESET;
        `DSC_CFG_DEMAP_LEVEL: cfg_reset = `DSC_DEMAP_LEVEL_RESET;
        default: cfg_reset = 32'd0;
      endcase
    end
  endfunction

  function [31:0] level_default;
    input integer index;
    input format_16qam;
    begin
      case (index)
        `DSC_CFG_EQ_CMA_RADIUS:
        level_default = format_16qam ? `DSC_EQ_CMA_RADIUS_16QAM : `DSC_EQ_CMA_RADIUS_QPSK;
        `DSC_CFG_EQ_DD_LEVEL:
        level_default = format_16qam ? `DSC_EQ_DD_LEVEL_16QAM : `DSC_EQ_DD_LEVEL_QPSK;
        `DSC_CFG_DEMAP_LEVEL:
        level_default = format_16qam ? `DSC_DEMAP_LEVEL_16QAM : `DSC_DEMAP_LEVEL_QPSK;
        default: level_default = 32'd0;
      endcase
    end
  endfunction

  function stat_mapped;
    input integer index;
    begin
      case (index)
        `DSC_STAT_FE_XII:            stat_mapped = 1'b1;
        `DSC_STAT_FE_XQQ:            stat_mapped = 1'b1;
        `DSC_STAT_FE_XIQ:            stat_mapped = 1'b1;
        `DSC_STAT_FE_YII:            stat_mapped = 1'b1;
        `DSC_STAT_FE_YQQ:            stat_mapped = 1'b1;
        `DSC_STAT_FE_YIQ:            stat_mapped = 1'b1;
        `DSC_STAT_FE_COUNT:          stat_mapped = 1'b1;
        `DSC_STAT_FE_POWER:          stat_mapped = 1'b1;
        `DSC_STAT_FE_GAIN:           stat_mapped = 1'b1;
        `DSC_STAT_EQ_STATUS:         stat_mapped = 1'b1;
        `DSC_STAT_EQ_REINIT_COUNT:   stat_mapped = 1'b1;
        `DSC_STAT_EQ_SING_METRIC:    stat_mapped = 1'b1;
        `DSC_STAT_FOE_ESTIMATE:      stat_mapped = 1'b1;
        `DSC_STAT_FOE_FREQ:          stat_mapped = 1'b1;
        `DSC_STAT_CPR_SLIP_COUNT:    stat_mapped = 1'b1;
        `DSC_STAT_CPR_PHASE:         stat_mapped = 1'b1;
        `DSC_STAT_TONE_DELTA:        stat_mapped = 1'b1;
        `DSC_STAT_TONE_POWER:        stat_mapped = 1'b1;
        `DSC_STAT_TIMING_STATUS:     stat_mapped = 1'b1;
        `DSC_STAT_TIMING_FREQ:       stat_mapped = 1'b1;
        `DSC_STAT_TIMING_STEPS:      stat_mapped = 1'b1;
        `DSC_STAT_CDEST_STATUS:      stat_mapped = 1'b1;
        `DSC_STAT_CDEST_RESULT:      stat_mapped = 1'b1;
        `DSC_STAT_CDEST_COST:        stat_mapped = 1'b1;
        `DSC_STAT_MON_SNR:           stat_mapped = 1'b1;
        `DSC_STAT_MON_EVM:           stat_mapped = 1'b1;
        `DSC_STAT_MON_SCALE:         stat_mapped = 1'b1;
        `DSC_STAT_MON_FREQ:          stat_mapped = 1'b1;
        `DSC_STAT_MON_CD:            stat_mapped = 1'b1;
        `DSC_STAT_MON_DGD:           stat_mapped = 1'b1;
        `DSC_STAT_MON_PDL:           stat_mapped = 1'b1;
        `DSC_STAT_MON_SLIP_COUNT:    stat_mapped = 1'b1;
        `DSC_STAT_SEQ_STATE:         stat_mapped = 1'b1;
        `DSC_STAT_SEQ_TIMEOUT_COUNT: stat_mapped = 1'b1;
        `DSC_STAT_SEQ_DELTA:         stat_mapped = 1'b1;
        `DSC_STAT_SEQ_SWEEP_CD:      stat_mapped = 1'b1;
        `DSC_STAT_SEQ_OWN_CD:        stat_mapped = 1'b1;
        `DSC_STAT_SEQ_LOCK_WORDS:    stat_mapped = 1'b1;
        `DSC_STAT_MON_LOL_COUNT:     stat_mapped = 1'b1;
        `DSC_STAT_MON_TAP:           stat_mapped = 1'b1;
        `DSC_STAT_MON_WINDOWS:       stat_mapped = 1'b1;
        default:                     stat_mapped = 1'b0;
      endcase
    end
  endfunction

  function [31:0] own_bits;
    input integer index;
    begin
      case (index)
        `DSC_OWN_CD_VALUE:    own_bits = `DSC_OWN_CD_VALUE_BITS;
        `DSC_OWN_CD_DELTA:    own_bits = `DSC_OWN_CD_DELTA_BITS;
        `DSC_OWN_EQ_CTRL:     own_bits = `DSC_OWN_EQ_CTRL_BITS;
        `DSC_OWN_FOE_CTRL:    own_bits = `DSC_OWN_FOE_CTRL_BITS;
        `DSC_OWN_FOE_NCO:     own_bits = `DSC_OWN_FOE_NCO_BITS;
        `DSC_OWN_DEMAP_SCALE: own_bits = `DSC_OWN_DEMAP_SCALE_BITS;
        default:              own_bits = 32'd0;
      endcase
    end
  endfunction

  function integer own_word;
    input integer index;
    begin
      case (index)
        `DSC_OWN_CD_VALUE: own_word = `DSC_CFG_CD_VALUE;
        `DSC_OWN_CD_DELTA: own_word = `DSC_CFG_CD_DELTA;
        `DSC_OWN_EQ_CTRL:  own_word = `DSC_CFG_EQ_CTRL;
        `DSC_OWN_FOE_CTRL: own_word = `DSC_CFG_FOE_CTRL;
        `DSC_OWN_FOE_NCO:  own_word = `DSC_CFG_FOE_NCO;
        default:           own_word = `DSC_CFG_DEMAP_SCALE;
      endcase
    end
  endfunction

  // state
  reg                   ctrl_srst_reg;
  reg                   pending_reg;
  reg                   busy_reg;
  reg                   srst_applied_reg;
  reg  [   EPOCH_W-1:0] epoch_reg;
  reg  [     HOP_W-1:0] commit_block_reg;
  reg  [     POS_W-1:0] pos_reg;
  reg  [     HOP_W-1:0] hop_reg;
  reg  [     HOP_W-1:0] word_hop_reg;
  reg                   root_first_reg;
  reg  [   EPOCH_W-1:0] root_epoch_reg;
  reg  [   NUM_EVT-1:0] irq_status_reg;
  reg  [   NUM_EVT-1:0] irq_enable_reg;
  reg                   irq_reg;
  reg  [    HOLD_W-1:0] hold_reg;
  reg  [TAP_ADDR_W-1:0] tap_addr_reg;
  reg  [TAP_HALF_W-1:0] tap_wre_reg;
  reg  [TAP_HALF_W-1:0] tap_wim_reg;
  reg                   tap_cmd_valid_reg;
  reg  [ TAP_CMD_W-1:0] tap_cmd_reg;

  wire [   NUM_CFG-1:0] cfg_mapped;
  wire [  NUM_STAT-1:0] stat_mapped_bits;
  wire [32*NUM_CFG-1:0] shadow_words;
  wire [32*NUM_CFG-1:0] reset_words;
  wire [32*NUM_CFG-1:0] committed_words;
  // only the sequencer enable of the pending set is read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [32*NUM_CFG-1:0] pending_words;
  /* verilator lint_on UNUSEDSIGNAL */

  // apb decode, sampled in every cycle of a transfer before it completes
  reg                   dp_wait_reg;
  wire                  apb_access = s_apb_psel & s_apb_penable & ~rst & ~dp_wait_reg;
  wire                  apb_sample = s_apb_psel & ~apb_access;

  wire [           3:0] addr_window = s_apb_paddr[11:8];
  wire [           5:0] addr_index = s_apb_paddr[7:2];
  wire                  addr_aligned = s_apb_paddr[1:0] == 2'b00;
  wire                  in_ctrl = addr_aligned & (addr_window == WIN_CTRL);
  wire                  in_cfg = addr_aligned & (addr_window == WIN_CFG);
  wire                  in_stat = addr_aligned & (addr_window == WIN_STAT);
  wire                  in_direct = addr_aligned & (addr_window == WIN_DIRECT);

  reg                   ctrl_mapped;
  reg                   ctrl_read_only;
  reg  [          31:0] ctrl_read_data;

  always @(*) begin
    ctrl_mapped    = 1'b1;
    ctrl_read_only = 1'b1;
    ctrl_read_data = 32'd0;
    case (addr_index)
      REG_ID:           ctrl_read_data = `DSC_ID_VALUE;
      REG_CONFIG:       ctrl_read_data = CONFIG_VALUE;
      REG_CTRL: begin
        ctrl_read_only = 1'b0;
        ctrl_read_data[`DSC_CTRL_SRST] = ctrl_srst_reg;
      end
      REG_COMMIT:       ctrl_read_only = 1'b0;
      REG_STATUS: begin
        ctrl_read_data[`DSC_STATUS_PENDING]      = pending_reg;
        ctrl_read_data[`DSC_STATUS_BUSY]         = busy_reg;
        ctrl_read_data[`DSC_STATUS_SRST_ACTIVE]  = ctrl_srst_reg;
        ctrl_read_data[`DSC_STATUS_SRST_APPLIED] = srst_applied_reg;
      end
      REG_COMMIT_BLOCK: ctrl_read_data = commit_block_reg;
      REG_EPOCH:        ctrl_read_data[EPOCH_W-1:0] = epoch_reg;
      REG_HOP_COUNT:    ctrl_read_data = word_hop_reg;
      REG_IRQ_STATUS: begin
        ctrl_read_only = 1'b0;
        ctrl_read_data[NUM_EVT-1:0] = irq_status_reg;
      end
      REG_IRQ_ENABLE: begin
        ctrl_read_only = 1'b0;
        ctrl_read_data[NUM_EVT-1:0] = irq_enable_reg;
      end
      default:          ctrl_mapped = 1'b0;
    endcase

    // A transfer held through rst is sampled in the last reset cycle, before the registers take
    // their reset values, so that sample returns the values they are about to take.
    if (rst && addr_index != REG_ID && addr_index != REG_CONFIG) begin
      ctrl_read_data = 32'd0;
    end
  end

  reg        direct_mapped;
  reg        direct_read_only;
  reg [31:0] direct_read_data;

  always @(*) begin
    direct_mapped    = 1'b1;
    direct_read_only = 1'b0;
    direct_read_data = 32'd0;
    case (addr_index)
      REG_EQ_TAP_ADDR: direct_read_data[TAP_ADDR_W-1:0] = tap_addr_reg;
      REG_EQ_TAP_WRE:  direct_read_data[TAP_HALF_W-1:0] = tap_wre_reg;
      REG_EQ_TAP_WIM:  direct_read_data[TAP_HALF_W-1:0] = tap_wim_reg;
      REG_EQ_TAP_CMD:  direct_read_data = 32'd0;
      REG_EQ_TAP_RRE: begin
        direct_read_only = 1'b1;
        direct_read_data[TAP_HALF_W-1:0] = tap_rdata[TAP_HALF_W-1:0];
      end
      REG_EQ_TAP_RIM: begin
        direct_read_only = 1'b1;
        direct_read_data[TAP_HALF_W-1:0] = tap_rdata[2*TAP_HALF_W-1:TAP_HALF_W];
      end
      default:         direct_mapped = 1'b0;
    endcase

    // registers of the register file read as reset in a reset cycle, as above
    if (rst && !direct_read_only) begin
      direct_read_data = 32'd0;
    end
  end

  wire addr_mapped = (in_ctrl & ctrl_mapped) | (in_cfg & cfg_mapped[addr_index]) |
      (in_stat & stat_mapped_bits[addr_index]) | (in_direct & direct_mapped);
  wire addr_read_only = (in_ctrl & ctrl_read_only) | in_stat | (in_direct & direct_read_only);
  wire addr_datapath = (in_ctrl & (addr_index == REG_HOP_COUNT)) | in_stat | in_direct;
  wire addr_error = ~addr_mapped | (s_apb_pwrite & addr_read_only);
  wire read_refused = addr_error | (addr_datapath & ctrl_srst_reg & ~rst) | s_apb_pwrite;

  reg [31:0] read_data;

  always @(*) begin
    read_data = 32'd0;
    if (!read_refused) begin
      case (addr_window)
        WIN_CFG: read_data = rst ? reset_words[32*addr_index+:32] : shadow_words[32*addr_index+:32];
        WIN_STAT: read_data = stat_words[32*addr_index+:32];
        WIN_DIRECT: read_data = direct_read_data;
        default: read_data = ctrl_read_data;
      endcase
    end
  end

  reg        dec_error_reg;
  reg        dec_datapath_reg;
  reg        dec_ctrl_reg;
  reg        dec_commit_reg;
  reg        dec_irq_status_reg;
  reg        dec_irq_enable_reg;
  reg        dec_cfg_reg;
  reg        dec_direct_reg;
  reg [ 5:0] dec_index_reg;
  reg [31:0] read_data_reg;

  always @(posedge clk) begin
    if (apb_sample) begin
      dec_error_reg      <= addr_error;
      dec_datapath_reg   <= addr_datapath;
      dec_ctrl_reg       <= in_ctrl & (addr_index == REG_CTRL);
      dec_commit_reg     <= in_ctrl & (addr_index == REG_COMMIT);
      dec_irq_status_reg <= in_ctrl & (addr_index == REG_IRQ_STATUS);
      dec_irq_enable_reg <= in_ctrl & (addr_index == REG_IRQ_ENABLE);
      dec_cfg_reg        <= in_cfg;
      dec_direct_reg     <= in_direct;
      dec_index_reg      <= addr_index;
      read_data_reg      <= read_data;
    end else if (rst) begin
      dec_error_reg      <= 1'b0;
      dec_datapath_reg   <= 1'b0;
      dec_ctrl_reg       <= 1'b0;
      dec_commit_reg     <= 1'b0;
      dec_irq_status_reg <= 1'b0;
      dec_irq_enable_reg <= 1'b0;
      dec_cfg_reg        <= 1'b0;
      dec_direct_reg     <= 1'b0;
      dec_index_reg      <= 6'd0;
      read_data_reg      <= 32'd0;
    end
  end

  // access phase
  wire commit_go = s_apb_pwdata[`DSC_COMMIT_GO];
  wire commit_refused = dec_commit_reg & s_apb_pwrite & commit_go & (pending_reg | ctrl_srst_reg);
  wire tap_busy = stat_words[32*`DSC_STAT_EQ_STATUS+`DSC_EQ_STATUS_TAP_BUSY];
  wire tap_cmd_refused = dec_direct_reg & (dec_index_reg == REG_EQ_TAP_CMD) & s_apb_pwrite &
      tap_busy;
  wire access_error = dec_error_reg | (dec_datapath_reg & ctrl_srst_reg) | commit_refused |
      tap_cmd_refused;
  wire apb_write = apb_access & s_apb_pwrite & ~access_error;

  wire write_ctrl = apb_write & dec_ctrl_reg;
  wire write_irq_status = apb_write & dec_irq_status_reg;
  wire write_irq_enable = apb_write & dec_irq_enable_reg;
  wire write_cfg = apb_write & dec_cfg_reg;
  wire write_direct = apb_write & dec_direct_reg;
  wire commit_accept = apb_write & dec_commit_reg & commit_go;

  assign s_apb_pready  = ~rst & ~dp_wait_reg;
  assign s_apb_pslverr = apb_access & access_error;
  assign s_apb_prdata  = read_data_reg;

  // soft reset
  wire srst_next = write_ctrl ? s_apb_pwdata[`DSC_CTRL_SRST] : ctrl_srst_reg;

  always @(posedge clk) begin
    if (rst) begin
      ctrl_srst_reg <= 1'b0;
    end else begin
      ctrl_srst_reg <= srst_next;
    end
  end

  assign srst = ctrl_srst_reg;

  // dp wait states after the soft reset
  localparam RELEASE_W = 2;
  localparam [RELEASE_W-1:0] RELEASE_CYCLES = 2'd2;

  reg [RELEASE_W-1:0] release_count_reg;
  wire srst_clear = ctrl_srst_reg & ~srst_next;
  wire release_stale = release_count_reg != {RELEASE_W{1'b0}};
  wire dp_wait_next = apb_sample & ~rst & addr_datapath & addr_mapped & release_stale;

  always @(posedge clk) begin
    if (rst) begin
      release_count_reg <= {RELEASE_W{1'b0}};
    end else if (srst_clear) begin
      release_count_reg <= RELEASE_CYCLES;
    end else if (release_stale) begin
      release_count_reg <= release_count_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      dp_wait_reg <= 1'b0;
    end else begin
      dp_wait_reg <= dp_wait_next;
    end
  end

  // counters that clear on read and the snapshot pointer act in the last sample of the read
  assign stat_read_valid = apb_sample & ~rst & ~s_apb_pwrite & in_stat & ~read_refused &
      ~dp_wait_next;
  assign stat_read_index = addr_index;

  // the tracker clears on the write that sets SRST, ahead of root_rst, so the next read sees it
  wire tracker_clear = root_rst | srst_next;

  // root word counter
  wire last_word = pos_reg == LAST_WORD;
  wire latch_point = root_tick & ~tracker_clear & (pos_reg == LATCH_WORD);

  // commit tracker
  wire release_now = busy_reg & root_tick & ~tracker_clear & (hold_reg == 1);
  reg own_differs_reg;
  wire latch_take = latch_point & (pending_reg | commit_accept | own_differs_reg) &
      (~busy_reg | release_now);
  wire firmware_take = latch_take & (pending_reg | commit_accept);
  wire latch_from_shadow = commit_accept;
  wire reset_apply = tracker_clear & pending_reg;
  wire firmware_load = firmware_take | reset_apply;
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

  assign root_first = root_first_reg;
  assign root_epoch = root_epoch_reg;

  // configuration sets
  genvar word;
  generate
    for (word = 0; word < NUM_CFG; word = word + 1) begin : g_cfg
      localparam [31:0] MASK = cfg_mask(word);
      localparam [31:0] RESET = cfg_reset(word) & MASK;

      assign cfg_mapped[word] = MASK != 32'd0;

      if (MASK != 32'd0) begin : g_mapped
        reg [31:0] shadow_reg;
        reg [31:0] pending_set_reg;
        reg [31:0] committed_reg;

        always @(posedge clk) begin
          if (rst) begin
            shadow_reg <= RESET;
          end else if (write_cfg && dec_index_reg == word) begin
            shadow_reg <= s_apb_pwdata & MASK;
          end
        end

        always @(posedge clk) begin
          if (rst) begin
            pending_set_reg <= RESET;
          end else if (commit_accept) begin
            pending_set_reg <= shadow_reg;
          end
        end

        always @(posedge clk) begin
          if (rst) begin
            committed_reg <= RESET;
          end else if (firmware_load) begin
            committed_reg <= latch_from_shadow ? shadow_reg : pending_set_reg;
          end
        end

        assign shadow_words[32*word+:32]    = shadow_reg;
        assign reset_words[32*word+:32]     = RESET;
        assign committed_words[32*word+:32] = committed_reg;
        assign pending_words[32*word+:32]   = pending_set_reg;
      end else begin : g_unmapped
        assign shadow_words[32*word+:32]    = 32'd0;
        assign reset_words[32*word+:32]     = 32'd0;
        assign committed_words[32*word+:32] = 32'd0;
        assign pending_words[32*word+:32]   = 32'd0;
      end
    end
  endgenerate

  // owned fields: committed copy, in force flag and the words the units see
  reg [NUM_OWN-1:0] own_words_reg;
  wire [NUM_OWN-1:0] own_equal;
  wire [32*NUM_CFG-1:0] own_overlay;
  wire [32*NUM_CFG-1:0] own_select;

  // The sequencer leaves IDLE only at its step tick after the commit that
  // enables it. Until then the copy owns the scale with the value 0, so the
  // LLRs are zero from the block of that commit.
  localparam [NUM_OWN-1:0] SCALE_ONLY = 1 << `DSC_OWN_DEMAP_SCALE;

  localparam ENABLE_BIT = 32 * `DSC_CFG_SEQ_CTRL + `DSC_SEQ_CTRL_ENABLE;

  wire enable_loaded = latch_from_shadow ? shadow_words[ENABLE_BIT] : pending_words[ENABLE_BIT];
  wire enable_now = committed_words[ENABLE_BIT];
  wire enable_next = firmware_load ? enable_loaded : enable_now;
  wire seq_idle = own_words == {NUM_OWN{1'b0}};
  wire scale_gate_now = enable_now & seq_idle;
  wire scale_gate_next = enable_next & seq_idle;
  wire [NUM_OWN-1:0] own_words_now = scale_gate_now ? SCALE_ONLY : own_words;
  wire [NUM_OWN-1:0] own_words_latch = scale_gate_next ? SCALE_ONLY : own_words;

  always @(posedge clk) begin
    if (rst) begin
      own_words_reg <= {NUM_OWN{1'b0}};
    end else if (tracker_clear) begin
      own_words_reg <= enable_next ? SCALE_ONLY : {NUM_OWN{1'b0}};
    end else if (latch_take) begin
      own_words_reg <= own_words_latch;
    end
  end

  genvar owned;
  generate
    for (owned = 0; owned < NUM_OWN; owned = owned + 1) begin : g_own
      localparam [31:0] BITS = own_bits(owned);
      localparam integer WORD = own_word(owned);
      reg [31:0] own_value_reg;

      localparam GATED = owned == `DSC_OWN_DEMAP_SCALE;
      wire [31:0] value_now = (GATED && scale_gate_now) ? 32'd0 : own_value[32*owned+:32] & BITS;
      wire [31:0] value_latch = (GATED && scale_gate_next) ? 32'd0 : own_value[32*owned+:32] & BITS;

      always @(posedge clk) begin
        if (rst || tracker_clear) begin
          own_value_reg <= 32'd0;
        end else if (latch_take) begin
          own_value_reg <= value_latch;
        end
      end

      assign own_equal[owned] = ~own_words_now[owned] | (value_now == own_value_reg);
      assign own_overlay[32*WORD+:32] = own_value_reg;
      assign own_select[32*WORD+:32] = own_words_reg[owned] ? BITS : 32'd0;
    end
  endgenerate

  genvar plain;
  generate
    for (plain = 0; plain < NUM_CFG; plain = plain + 1) begin : g_plain
      if (plain != `DSC_CFG_CD_VALUE && plain != `DSC_CFG_CD_DELTA && plain != `DSC_CFG_EQ_CTRL &&
          plain != `DSC_CFG_FOE_CTRL && plain != `DSC_CFG_FOE_NCO &&
          plain != `DSC_CFG_DEMAP_SCALE) begin : g_none
        assign own_overlay[32*plain+:32] = 32'd0;
        assign own_select[32*plain+:32]  = 32'd0;
      end
    end
  endgenerate

  // the sequencer changes its words only at its step tick, well before the next latch point, so
  // a compare registered one cycle late is still exact there
  always @(posedge clk) begin
    if (rst || latch_take) begin
      own_differs_reg <= 1'b0;
    end else begin
      own_differs_reg <= (own_words_now != own_words_reg) | ~&own_equal;
    end
  end

  assign own_in_force = ~own_differs_reg;

  // levels in use
  // A level word of 0 takes the level of the format in the same committed set, so both change at
  // one block boundary. The shadow register keeps the 0 that was written.
  localparam FORMAT_BIT = 32 * `DSC_CFG_DEMAP_CTRL + `DSC_DEMAP_CTRL_FORMAT;

  wire format_16qam = committed_words[FORMAT_BIT];
  wire [32*NUM_CFG-1:0] unit_words = (committed_words & ~own_select) | (own_overlay & own_select);
  wire [32*NUM_CFG-1:0] level_words;

  genvar level;
  generate
    for (level = 0; level < NUM_CFG; level = level + 1) begin : g_level
      localparam [31:0] LEVEL_QPSK = level_default(level, 1'b0);
      localparam [31:0] LEVEL_16QAM = level_default(level, 1'b1);
      wire [31:0] written = unit_words[32*level+:32];

      if (LEVEL_QPSK != 32'd0) begin : g_format
        wire [31:0] format_level = format_16qam ? LEVEL_16QAM : LEVEL_QPSK;
        assign level_words[32*level+:32] = (written == 32'd0) ? format_level : written;
      end else begin : g_written
        assign level_words[32*level+:32] = written;
      end
    end
  endgenerate

  assign cfg_committed = level_words;

  genvar stat;
  generate
    for (stat = 0; stat < NUM_STAT; stat = stat + 1) begin : g_stat
      assign stat_mapped_bits[stat] = stat_mapped(stat);
    end
  endgenerate

  // equalizer tap access
  wire tap_cmd_issue = write_direct && dec_index_reg == REG_EQ_TAP_CMD &&
      s_apb_pwdata[TAP_CMD_W-1:0] != {TAP_CMD_W{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      tap_addr_reg <= {TAP_ADDR_W{1'b0}};
      tap_wre_reg  <= {TAP_HALF_W{1'b0}};
      tap_wim_reg  <= {TAP_HALF_W{1'b0}};
    end else if (write_direct) begin
      case (dec_index_reg)
        REG_EQ_TAP_ADDR: tap_addr_reg <= s_apb_pwdata[TAP_ADDR_W-1:0];
        REG_EQ_TAP_WRE:  tap_wre_reg <= s_apb_pwdata[TAP_HALF_W-1:0];
        REG_EQ_TAP_WIM:  tap_wim_reg <= s_apb_pwdata[TAP_HALF_W-1:0];
        default:         ;
      endcase
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      tap_cmd_valid_reg <= 1'b0;
      tap_cmd_reg       <= {TAP_CMD_W{1'b0}};
    end else begin
      tap_cmd_valid_reg <= tap_cmd_issue;
      if (tap_cmd_issue) begin
        tap_cmd_reg <= s_apb_pwdata[TAP_CMD_W-1:0];
      end
    end
  end

  assign tap_addr      = tap_addr_reg;
  assign tap_wdata     = {tap_wim_reg, tap_wre_reg};
  assign tap_cmd_valid = tap_cmd_valid_reg;
  assign tap_cmd       = tap_cmd_reg;

  // interrupt
  wire [NUM_EVT-1:0] event_bits = {events[NUM_EVT-1:1], release_now} & EVT_MASK;
  wire [NUM_EVT-1:0] irq_clear = write_irq_status ? s_apb_pwdata[NUM_EVT-1:0] : {NUM_EVT{1'b0}};
  wire [NUM_EVT-1:0] irq_status_next = (irq_status_reg & ~irq_clear) | event_bits;
  wire [NUM_EVT-1:0] irq_enable_next = write_irq_enable ? s_apb_pwdata[NUM_EVT-1:0] & EVT_MASK :
      irq_enable_reg;

  always @(posedge clk) begin
    if (rst) begin
      irq_status_reg <= {NUM_EVT{1'b0}};
      irq_enable_reg <= {NUM_EVT{1'b0}};
      irq_reg        <= 1'b0;
    end else begin
      irq_status_reg <= irq_status_next;
      irq_enable_reg <= irq_enable_next;
      irq_reg        <= |(irq_status_next & irq_enable_next);
    end
  end

  assign irq = irq_reg;

  // events[0] is raised by the tracker itself, and the done sideband is read only by the bound
  // checker, which confirms that the last unit loaded a commit before its release
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = &{1'b0, events[`DSC_EVT_COMMIT_DONE], done_tick, done_valid, done_first, done_epoch};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
