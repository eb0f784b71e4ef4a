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

  localparam NUM_STAT = `DSC_NUM_STAT;
  localparam NUM_EVT = `DSC_NUM_EVT;
  localparam EPOCH_W = `DSC_EPOCH_W;
  localparam [31:0] CONFIG_VALUE = (LOG2N << 16) | P;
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

  // state
  reg                   ctrl_srst_reg;
  reg  [   NUM_EVT-1:0] irq_status_reg;
  reg  [   NUM_EVT-1:0] irq_enable_reg;
  reg                   irq_reg;
  reg  [TAP_ADDR_W-1:0] tap_addr_reg;
  reg  [TAP_HALF_W-1:0] tap_wre_reg;
  reg  [TAP_HALF_W-1:0] tap_wim_reg;
  reg                   tap_cmd_valid_reg;
  reg  [ TAP_CMD_W-1:0] tap_cmd_reg;

  wire [  NUM_STAT-1:0] stat_mapped_bits;

  // from the tracker and the configuration sets
  wire [          31:0] cfg_read_data;
  wire                  cfg_read_mapped;
  wire                  latch_take;
  wire                  firmware_load;
  wire                  tracker_clear;
  wire                  release_now;
  wire                  pending;
  wire                  busy;
  wire                  srst_applied;
  wire [   EPOCH_W-1:0] epoch;
  wire [          31:0] commit_block;
  wire [          31:0] word_hop;
  wire                  own_differs;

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
        ctrl_read_data[`DSC_STATUS_PENDING]      = pending;
        ctrl_read_data[`DSC_STATUS_BUSY]         = busy;
        ctrl_read_data[`DSC_STATUS_SRST_ACTIVE]  = ctrl_srst_reg;
        ctrl_read_data[`DSC_STATUS_SRST_APPLIED] = srst_applied;
      end
      REG_COMMIT_BLOCK: ctrl_read_data = commit_block;
      REG_EPOCH:        ctrl_read_data[EPOCH_W-1:0] = epoch;
      REG_HOP_COUNT:    ctrl_read_data = word_hop;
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

  wire addr_mapped = (in_ctrl & ctrl_mapped) | (in_cfg & cfg_read_mapped) |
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
        WIN_CFG: read_data = cfg_read_data;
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
  wire commit_refused = dec_commit_reg & s_apb_pwrite & commit_go & (pending | ctrl_srst_reg);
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

  // dp wait states after either reset
  // The units leave reset two cycles after rst or SRST falls, because the reset reaches them
  // through the tick tree, so a dp transfer in progress then is held until they have.
  localparam RELEASE_W = 2;
  localparam [RELEASE_W-1:0] RELEASE_CYCLES = 2'd2;

  reg [RELEASE_W-1:0] release_count_reg;
  wire srst_clear = ctrl_srst_reg & ~srst_next;
  wire release_stale = release_count_reg != {RELEASE_W{1'b0}};
  wire dp_hold = rst | release_stale;
  wire dp_wait_next = apb_sample & addr_datapath & addr_mapped & dp_hold;

  always @(posedge clk) begin
    if (rst || srst_clear) begin
      release_count_reg <= RELEASE_CYCLES;
    end else if (release_stale) begin
      release_count_reg <= release_count_reg - 1'b1;
    end
  end

  // a dp transfer sampled in a reset cycle leaves the reset waiting
  always @(posedge clk) begin
    dp_wait_reg <= dp_wait_next;
  end

  // counters that clear on read and the snapshot pointer act in the last sample of the read
  assign stat_read_valid = apb_sample & ~rst & ~s_apb_pwrite & in_stat & ~read_refused &
      ~dp_wait_next;
  assign stat_read_index = addr_index;

  // word counter and commit tracker
  dsc_ctrl_commit #(
      .P(P),
      .N(N)
  ) u_commit (
      .clk          (clk),
      .rst          (rst),
      .root_tick    (root_tick),
      .root_rst     (root_rst),
      .commit_accept(commit_accept),
      .srst_next    (srst_next),
      .own_differs  (own_differs),
      .latch_take   (latch_take),
      .firmware_load(firmware_load),
      .tracker_clear(tracker_clear),
      .release_now  (release_now),
      .pending      (pending),
      .busy         (busy),
      .srst_applied (srst_applied),
      .epoch        (epoch),
      .commit_block (commit_block),
      .word_hop     (word_hop),
      .root_first   (root_first),
      .root_epoch   (root_epoch)
  );

  // shadow, pending and committed sets, owned fields and levels
  dsc_ctrl_cfg #(
      .N(N)
  ) u_cfg (
      .clk          (clk),
      .rst          (rst),
      .write_cfg    (write_cfg),
      .write_index  (dec_index_reg),
      .write_data   (s_apb_pwdata),
      .commit_accept(commit_accept),
      .firmware_load(firmware_load),
      .latch_take   (latch_take),
      .tracker_clear(tracker_clear),
      .read_index   (addr_index),
      .read_data    (cfg_read_data),
      .read_mapped  (cfg_read_mapped),
      .own_words    (own_words),
      .own_value    (own_value),
      .own_differs  (own_differs),
      .own_in_force (own_in_force),
      .cfg_committed(cfg_committed)
  );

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
