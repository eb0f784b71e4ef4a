`include "dsc_defs.vh"
`include "dsc_regs.vh"

module dsc_ctrl_cfg #(
    parameter N = 2048
) (
    input                        clk,
    input                        rst,
    input                        write_cfg,
    input  [                5:0] write_index,
    input  [               31:0] write_data,
    input                        commit_accept,
    input                        firmware_load,
    input                        latch_take,
    input                        tracker_clear,
    input  [                5:0] read_index,
    output [               31:0] read_data,
    output                       read_mapped,
    input  [   `DSC_NUM_OWN-1:0] own_words,
    input  [32*`DSC_NUM_OWN-1:0] own_value,
    output                       own_differs,
    output                       own_in_force,
    output [32*`DSC_NUM_CFG-1:0] cfg_committed
);

  localparam NUM_CFG = `DSC_NUM_CFG;
  localparam NUM_OWN = `DSC_NUM_OWN;
  localparam integer CD_SCALE_RATIO = 2048 / N;
  localparam [31:0] CD_SCALE_RESET = `DSC_CD_SCALE_2048 * CD_SCALE_RATIO * CD_SCALE_RATIO;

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

  wire [   NUM_CFG-1:0] cfg_mapped;
  wire [32*NUM_CFG-1:0] shadow_words;
  wire [32*NUM_CFG-1:0] reset_words;
  wire [32*NUM_CFG-1:0] committed_words;
  // only the sequencer enable of the pending set is read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [32*NUM_CFG-1:0] pending_words;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                  latch_from_shadow = commit_accept;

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
          end else if (write_cfg && write_index == word) begin
            shadow_reg <= write_data & MASK;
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

  // shadow word read, as reset in a reset cycle
  assign read_data   = rst ? reset_words[32*read_index+:32] : shadow_words[32*read_index+:32];
  assign read_mapped = cfg_mapped[read_index];

  // owned fields: committed copy, in force flag and the words the units see
  reg [NUM_OWN-1:0] own_words_reg;
  reg own_differs_reg;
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

  assign own_differs  = own_differs_reg;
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

endmodule
