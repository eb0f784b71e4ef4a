`include "dsc_defs.vh"
`include "dsc_regs.vh"

module dsc_monitor #(
    parameter P = 160
) (
    input                                   clk,
    input                                   rst,
    input                                   tick,
    input                                   s_cpr_valid,
    input                                   s_cpr_first,
    input  [              `DSC_EPOCH_W-1:0] s_cpr_epoch,
    // only the measured positions are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  [               P*`DSC_EQ_W-1:0] s_cpr_x,
    input  [               P*`DSC_EQ_W-1:0] s_cpr_y,
    /* verilator lint_on UNUSEDSIGNAL */
    input  [2*`DSC_NUM_TAPS*`DSC_TAP_W-1:0] s_tap,
    input  [                          31:0] foe_estimate,
    input  [                          31:0] foe_freq,
    input  [                          31:0] cpr_slip_count,
    input  [                          31:0] cfg_mon_ctrl,
    input  [                          31:0] cfg_mon_llr_gain,
    input  [                          31:0] cfg_cd_value,
    input  [                          31:0] cfg_eq_dd_level,
    input  [                          31:0] cfg_demap_ctrl,
    input  [                          31:0] cfg_demap_level,
    input                                   lol,
    input                                   stat_read_valid,
    input  [                           5:0] stat_read_index,
    output                                  m_mon_valid,
    output [                          15:0] m_mon_evm_x,
    output [                          15:0] m_mon_evm_y,
    output [                           7:0] m_mon_slips,
    output [                          23:0] m_mon_scale,
    output [                     32*11-1:0] stat_mon
);

  localparam EQ_W = `DSC_EQ_W;
  localparam EPOCH_W = `DSC_EPOCH_W;
  localparam SYMS = P / 2;
  localparam NUM_POS = (P >= 80) ? 8 : 2;
  localparam STRIDE = SYMS / NUM_POS;
  localparam NUM_COMP = 2 * NUM_POS;
  localparam COUNT_W = 16;
  localparam CD_W = 18;
  localparam FREQ_W = 21;
  localparam SCALE_W = 12;
  localparam [4:0] WINDOW_MIN = 5'd10;
  localparam [4:0] WINDOW_MAX = 5'd16;
  localparam [7:0] SIG_WRITE = 8'd127;
  localparam [8:0] TAP_WRITE = 9'd319;
  localparam [5:0] STAT_SLIP = `DSC_STAT_MON_SLIP_COUNT;
  localparam [5:0] STAT_LOL = `DSC_STAT_MON_LOL_COUNT;
  localparam [5:0] STAT_TAP = `DSC_STAT_MON_TAP;

  // fields, loaded with the first word of a new epoch and in reset
  reg  [EPOCH_W-1:0] epoch_reg;
  reg  [        4:0] window_reg;
  reg  [       31:0] gain_reg;
  reg  [   CD_W-1:0] cd_reg;
  reg  [        8:0] level_a_reg;
  reg                format_reg;
  reg  [        8:0] level_d_reg;

  wire               load = s_cpr_valid & s_cpr_first & (s_cpr_epoch != epoch_reg);
  wire [        4:0] window_field = load ? cfg_mon_ctrl[`DSC_MON_CTRL_WINDOW] : window_reg;
  wire [       31:0] gain_field = load ? cfg_mon_llr_gain : gain_reg;
  wire [   CD_W-1:0] cd_field = load ? cfg_cd_value[CD_W-1:0] : cd_reg;
  wire [        8:0] level_a_field = load ? cfg_eq_dd_level[`DSC_EQ_DD_LEVEL_A] : level_a_reg;
  wire               format_field = load ? cfg_demap_ctrl[`DSC_DEMAP_CTRL_FORMAT] : format_reg;
  wire [        8:0] level_d_field = load ? cfg_demap_level[`DSC_DEMAP_LEVEL_D] : level_d_reg;

  always @(posedge clk) begin
    if (rst) begin
      epoch_reg   <= {EPOCH_W{1'b0}};
      window_reg  <= cfg_mon_ctrl[`DSC_MON_CTRL_WINDOW];
      gain_reg    <= cfg_mon_llr_gain;
      cd_reg      <= cfg_cd_value[CD_W-1:0];
      level_a_reg <= cfg_eq_dd_level[`DSC_EQ_DD_LEVEL_A];
      format_reg  <= cfg_demap_ctrl[`DSC_DEMAP_CTRL_FORMAT];
      level_d_reg <= cfg_demap_level[`DSC_DEMAP_LEVEL_D];
    end else if (tick && load) begin
      epoch_reg   <= s_cpr_epoch;
      window_reg  <= window_field;
      gain_reg    <= gain_field;
      cd_reg      <= cd_field;
      level_a_reg <= level_a_field;
      format_reg  <= format_field;
      level_d_reg <= level_d_field;
    end
  end

  // window of 2^W valid words
  wire [4:0] window_log = (window_field < WINDOW_MIN) ? WINDOW_MIN :
      (window_field > WINDOW_MAX) ? WINDOW_MAX : window_field;
  wire [16:0] window_words = 17'd1 << window_log;
  reg [COUNT_W-1:0] count_reg;
  wire last = s_cpr_valid & ({1'b0, count_reg} >= window_words - 17'd1);

  always @(posedge clk) begin
    if (rst) begin
      count_reg <= {COUNT_W{1'b0}};
    end else if (tick && s_cpr_valid) begin
      count_reg <= last ? {COUNT_W{1'b0}} : count_reg + 1'b1;
    end
  end

  // chosen components
  wire [NUM_COMP*EQ_W-1:0] comp_x;
  wire [NUM_COMP*EQ_W-1:0] comp_y;

  genvar pos;
  generate
    for (pos = 0; pos < NUM_POS; pos = pos + 1) begin : g_pos
      localparam integer SYMBOL = pos * STRIDE;
      assign comp_x[2*pos*EQ_W+:2*EQ_W] = s_cpr_x[2*SYMBOL*EQ_W+:2*EQ_W];
      assign comp_y[2*pos*EQ_W+:2*EQ_W] = s_cpr_y[2*SYMBOL*EQ_W+:2*EQ_W];
    end
  endgenerate

  reg                     valid_in_reg;
  reg                     last_in_reg;
  reg [NUM_COMP*EQ_W-1:0] comp_x_reg;
  reg [NUM_COMP*EQ_W-1:0] comp_y_reg;
  reg                     format_in_reg;
  reg [              8:0] level_a_in_reg;
  reg [              8:0] level_d_in_reg;

  always @(posedge clk) begin
    if (rst) begin
      valid_in_reg <= 1'b0;
      last_in_reg  <= 1'b0;
    end else if (tick) begin
      valid_in_reg <= s_cpr_valid;
      last_in_reg  <= last;
    end
  end

  always @(posedge clk) begin
    if (tick) begin
      comp_x_reg     <= comp_x;
      comp_y_reg     <= comp_y;
      format_in_reg  <= format_field;
      level_a_in_reg <= level_a_field;
      level_d_in_reg <= level_d_field;
    end
  end

  wire [15:0] snr_x;
  wire [15:0] snr_y;
  wire [15:0] evm_x;
  wire [15:0] evm_y;
  wire        sym_done_x;
  wire        sym_done_y;

  dsc_monitor_sym #(
      .NUM_COMP(NUM_COMP)
  ) u_sym_x (
      .clk      (clk),
      .rst      (rst),
      .tick     (tick),
      .s_valid  (valid_in_reg),
      .s_last   (last_in_reg),
      .s_comp   (comp_x_reg),
      .s_format (format_in_reg),
      .s_level_a(level_a_in_reg),
      .s_level_d(level_d_in_reg),
      .m_snr    (snr_x),
      .m_evm    (evm_x),
      .m_done   (sym_done_x)
  );

  dsc_monitor_sym #(
      .NUM_COMP(NUM_COMP)
  ) u_sym_y (
      .clk      (clk),
      .rst      (rst),
      .tick     (tick),
      .s_valid  (valid_in_reg),
      .s_last   (last_in_reg),
      .s_comp   (comp_y_reg),
      .s_format (format_in_reg),
      .s_level_a(level_a_in_reg),
      .s_level_d(level_d_in_reg),
      .m_snr    (snr_y),
      .m_evm    (evm_y),
      .m_done   (sym_done_y)
  );

  // slips seen on the carrier recovery's counts
  reg [15:0] slip_last_x_reg;
  reg [15:0] slip_last_y_reg;
  reg [7:0] window_slips_reg;
  wire slip_x = cpr_slip_count[15:0] != slip_last_x_reg;
  wire slip_y = cpr_slip_count[31:16] != slip_last_y_reg;
  wire [8:0] slips_sum = {1'b0, window_slips_reg} + {7'd0, slip_x} + {7'd0, slip_y};
  wire [7:0] slips_now = slips_sum[8] ? 8'hFF : slips_sum[7:0];

  always @(posedge clk) begin
    if (rst) begin
      slip_last_x_reg  <= 16'd0;
      slip_last_y_reg  <= 16'd0;
      window_slips_reg <= 8'd0;
    end else if (tick) begin
      slip_last_x_reg  <= cpr_slip_count[15:0];
      slip_last_y_reg  <= cpr_slip_count[31:16];
      window_slips_reg <= last ? 8'd0 : slips_now;
    end
  end

  // figures of the window taken at its last word
  wire [FREQ_W-1:0] freq_offset = {foe_estimate[19], foe_estimate[19:0]} -
      {foe_freq[19], foe_freq[19:0]};
  reg [15:0] gain_end_reg;
  reg [CD_W-1:0] cd_end_reg;
  reg [FREQ_W-1:0] freq_end_reg;
  reg freq_valid_end_reg;
  reg [7:0] slips_end_reg;

  always @(posedge clk) begin
    if (tick && last) begin
      gain_end_reg       <= format_field ? gain_field[31:16] : gain_field[15:0];
      cd_end_reg         <= cd_field;
      freq_end_reg       <= freq_offset;
      freq_valid_end_reg <= foe_estimate[31];
      slips_end_reg      <= slips_now;
    end
  end

  // llr scale from the snr
  reg [31:0] product_x_reg;
  reg [31:0] product_y_reg;
  reg [SCALE_W-1:0] scale_x_reg;
  reg [SCALE_W-1:0] scale_y_reg;
  // the product of two 16-bit values leaves room for the rounding constant
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] rounded_x = product_x_reg + 32'd2048;
  wire [31:0] rounded_y = product_y_reg + 32'd2048;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (tick) begin
      product_x_reg <= snr_x * gain_end_reg;
      product_y_reg <= snr_y * gain_end_reg;
      scale_x_reg   <= (rounded_x[31:12] > 20'd4095) ? 12'hFFF : rounded_x[23:12];
      scale_y_reg   <= (rounded_y[31:12] > 20'd4095) ? 12'hFFF : rounded_y[23:12];
    end
  end

  // the snapshot stays while firmware reads it out
  wire        tap_read = stat_read_valid & (stat_read_index == STAT_TAP);
  wire [ 5:0] tap_pointer;
  wire        capture = last & (tap_pointer == 6'd0) & ~tap_read;
  wire [31:0] tap_word;
  wire [15:0] dgd;
  wire [15:0] pdl;
  wire        tap_done;

  dsc_monitor_tap u_tap (
      .clk       (clk),
      .rst       (rst),
      .tick      (tick),
      .capture   (capture),
      .s_tap     (s_tap),
      .read_next (tap_read),
      .pointer   (tap_pointer),
      .m_tap_word(tap_word),
      .m_dgd     (dgd),
      .m_pdl     (pdl),
      .m_done    (tap_done)
  );

  // results are written at fixed ticks after the last word
  reg        sig_busy_reg;
  reg  [7:0] sig_count_reg;
  reg        tap_busy_reg;
  reg  [8:0] tap_count_reg;
  wire       sig_write = tick & sig_busy_reg & (sig_count_reg == SIG_WRITE);
  wire       tap_write = tick & tap_busy_reg & (tap_count_reg == TAP_WRITE);

  always @(posedge clk) begin
    if (rst) begin
      sig_busy_reg  <= 1'b0;
      sig_count_reg <= 8'd0;
      tap_busy_reg  <= 1'b0;
      tap_count_reg <= 9'd0;
    end else if (tick) begin
      if (last) begin
        sig_busy_reg  <= 1'b1;
        sig_count_reg <= 8'd0;
      end else if (sig_write) begin
        sig_busy_reg <= 1'b0;
      end else if (sig_busy_reg) begin
        sig_count_reg <= sig_count_reg + 1'b1;
      end

      if (capture) begin
        tap_busy_reg  <= 1'b1;
        tap_count_reg <= 9'd0;
      end else if (tap_write) begin
        tap_busy_reg <= 1'b0;
      end else if (tap_busy_reg) begin
        tap_count_reg <= tap_count_reg + 1'b1;
      end
    end
  end

  reg [      31:0] snr_reg;
  reg [      31:0] evm_reg;
  reg [      31:0] scale_reg;
  reg [FREQ_W-1:0] freq_reg;
  reg              freq_valid_reg;
  reg [  CD_W-1:0] cd_stat_reg;
  reg [      15:0] windows_reg;
  reg [      15:0] dgd_reg;
  reg [      15:0] pdl_reg;
  reg [       7:0] slips_reg;
  reg              mon_valid_reg;

  always @(posedge clk) begin
    if (rst) begin
      snr_reg        <= 32'd0;
      evm_reg        <= 32'd0;
      scale_reg      <= 32'd0;
      freq_reg       <= {FREQ_W{1'b0}};
      freq_valid_reg <= 1'b0;
      cd_stat_reg    <= {CD_W{1'b0}};
      windows_reg    <= 16'd0;
      dgd_reg        <= 16'd0;
      pdl_reg        <= 16'd0;
      slips_reg      <= 8'd0;
      mon_valid_reg  <= 1'b0;
    end else if (tick) begin
      mon_valid_reg <= sig_write;
      if (sig_write) begin
        snr_reg        <= {snr_y, snr_x};
        evm_reg        <= {evm_y, evm_x};
        scale_reg      <= {4'd0, scale_y_reg, 4'd0, scale_x_reg};
        freq_reg       <= freq_end_reg;
        freq_valid_reg <= freq_valid_end_reg;
        cd_stat_reg    <= cd_end_reg;
        windows_reg    <= windows_reg + 1'b1;
        slips_reg      <= slips_end_reg;
      end
      if (tap_write) begin
        dgd_reg <= dgd;
        pdl_reg <= pdl;
      end
    end
  end

  // counters, saturating and cleared by a read
  reg  [15:0] slip_count_x_reg;
  reg  [15:0] slip_count_y_reg;
  reg  [15:0] lol_count_reg;
  wire        slip_clear = stat_read_valid & (stat_read_index == STAT_SLIP);
  wire        lol_clear = stat_read_valid & (stat_read_index == STAT_LOL);
  wire [15:0] slip_base_x = slip_clear ? 16'd0 : slip_count_x_reg;
  wire [15:0] slip_base_y = slip_clear ? 16'd0 : slip_count_y_reg;
  wire [15:0] lol_base = lol_clear ? 16'd0 : lol_count_reg;
  wire        slip_step_x = tick & slip_x & (slip_base_x != 16'hFFFF);
  wire        slip_step_y = tick & slip_y & (slip_base_y != 16'hFFFF);
  wire        lol_step = tick & lol & (lol_base != 16'hFFFF);

  always @(posedge clk) begin
    if (rst) begin
      slip_count_x_reg <= 16'd0;
      slip_count_y_reg <= 16'd0;
      lol_count_reg    <= 16'd0;
    end else begin
      slip_count_x_reg <= slip_base_x + {15'd0, slip_step_x};
      slip_count_y_reg <= slip_base_y + {15'd0, slip_step_y};
      lol_count_reg    <= lol_base + {15'd0, lol_step};
    end
  end

  assign m_mon_valid = mon_valid_reg;
  assign m_mon_evm_x = evm_reg[15:0];
  assign m_mon_evm_y = evm_reg[31:16];
  assign m_mon_slips = slips_reg;
  assign m_mon_scale = {scale_reg[27:16], scale_reg[11:0]};

  // status words 0x2A0 to 0x2BC and 0x2E0 to 0x2E8
  assign stat_mon[32*0+:32] = snr_reg;
  assign stat_mon[32*1+:32] = evm_reg;
  assign stat_mon[32*2+:32] = scale_reg;
  assign stat_mon[32*3+:32] = {freq_valid_reg, {(31 - FREQ_W) {1'b0}}, freq_reg};
  assign stat_mon[32*4+:32] = {{(32 - CD_W) {1'b0}}, cd_stat_reg};
  assign stat_mon[32*5+:32] = {16'd0, dgd_reg};
  assign stat_mon[32*6+:32] = {16'd0, pdl_reg};
  assign stat_mon[32*7+:32] = {slip_count_y_reg, slip_count_x_reg};
  assign stat_mon[32*8+:32] = {16'd0, lol_count_reg};
  assign stat_mon[32*9+:32] = tap_word;
  assign stat_mon[32*10+:32] = {16'd0, windows_reg};

  // only the named fields of the committed words are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = &{1'b0, cfg_mon_ctrl[31:5], cfg_cd_value[31:18], cfg_eq_dd_level[31:9],
      cfg_demap_ctrl[31:1], cfg_demap_level[31:9], foe_estimate[30:20], foe_freq[31:20],
      sym_done_x, sym_done_y, tap_done};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
