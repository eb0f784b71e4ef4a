`include "dsc_regs.vh"

module dsc_ctrl_seq_formal #(
    parameter TIMEOUT_MAX = 3,
    parameter MAX_GAP = 2
) (
    input        clk,
    input        rst,
    input        tick,
    input [31:0] cfg_seq_ctrl,
    input [31:0] cfg_seq_cd,
    input [31:0] cfg_seq_timeout_a,
    input [31:0] cfg_seq_timeout_b,
    input [31:0] cfg_seq_timeout_c,
    input [31:0] cfg_seq_timeout_d,
    input [31:0] cfg_seq_dwell,
    input [31:0] cfg_seq_lock,
    input [31:0] cfg_seq_lol,
    input [31:0] cfg_demap_ctrl,
    input        own_in_force,
    input        tone_valid,
    input [11:0] tone_delta,
    input        cand_valid,
    input [17:0] cand_cd,
    input        sweep_done,
    input [17:0] sweep_cd,
    input        timing_lock,
    input [15:0] eq_reinit_count,
    input        mon_valid,
    input [15:0] mon_evm_x,
    input [15:0] mon_evm_y,
    input [ 7:0] mon_slips,
    input [23:0] mon_scale,
    input        stat_read_valid,
    input [ 5:0] stat_read_index
);

  localparam TICK_BOUND = 10 * TIMEOUT_MAX;
  localparam CYCLE_BOUND = (MAX_GAP + 1) * (TICK_BOUND + 1);

  wire [`DSC_NUM_OWN-1:0] own_words;
  wire [32*`DSC_NUM_OWN-1:0] own_value;
  wire sweep_start;
  wire cand_applied;
  wire [31:0] cand_block;
  wire sweep_abort;
  wire timing_hold;
  wire lol;
  wire [32*6-1:0] stat_seq;
  wire evt_seq_timeout;
  wire evt_loss_of_lock;

  dsc_ctrl_seq #(
      .P          (16),
      .N          (256),
      .TIMEOUT_MAX(TIMEOUT_MAX)
  ) u_seq (
      .clk              (clk),
      .rst              (rst),
      .tick             (tick),
      .cfg_seq_ctrl     (cfg_seq_ctrl),
      .cfg_seq_cd       (cfg_seq_cd),
      .cfg_seq_timeout_a(cfg_seq_timeout_a),
      .cfg_seq_timeout_b(cfg_seq_timeout_b),
      .cfg_seq_timeout_c(cfg_seq_timeout_c),
      .cfg_seq_timeout_d(cfg_seq_timeout_d),
      .cfg_seq_dwell    (cfg_seq_dwell),
      .cfg_seq_lock     (cfg_seq_lock),
      .cfg_seq_lol      (cfg_seq_lol),
      .cfg_demap_ctrl   (cfg_demap_ctrl),
      .own_in_force     (own_in_force),
      .own_words        (own_words),
      .own_value        (own_value),
      .tone_valid       (tone_valid),
      .tone_delta       (tone_delta),
      .sweep_start      (sweep_start),
      .cand_valid       (cand_valid),
      .cand_cd          (cand_cd),
      .cand_applied     (cand_applied),
      .cand_block       (cand_block),
      .sweep_abort      (sweep_abort),
      .sweep_done       (sweep_done),
      .sweep_cd         (sweep_cd),
      .timing_lock      (timing_lock),
      .timing_hold      (timing_hold),
      .eq_reinit_count  (eq_reinit_count),
      .mon_valid        (mon_valid),
      .mon_evm_x        (mon_evm_x),
      .mon_evm_y        (mon_evm_y),
      .mon_slips        (mon_slips),
      .mon_scale        (mon_scale),
      .lol              (lol),
      .stat_read_valid  (stat_read_valid),
      .stat_read_index  (stat_read_index),
      .stat_seq         (stat_seq),
      .evt_seq_timeout  (evt_seq_timeout),
      .evt_loss_of_lock (evt_loss_of_lock)
  );

  wire [3:0] state = stat_seq[3:0];
  wire timed = (state != 4'd0) && (state != 4'd8);

  localparam EQ_BASE = 32 * `DSC_OWN_EQ_CTRL;
  wire [1:0] own_mode = own_value[EQ_BASE+:2];
  wire own_qam_dd = own_value[EQ_BASE+`DSC_EQ_CTRL_QAM_DD];
  wire decided = (state == 4'd6) || (state == 4'd7) || (state == 4'd8);

  // environment: reset first, then at most MAX_GAP cycles without a tick
  reg init_reg = 1'b1;
  reg [7:0] gap_reg = 8'd0;

  always @(posedge clk) begin
    init_reg <= 1'b0;
    gap_reg  <= (tick || rst) ? 8'd0 : gap_reg + 8'd1;
  end

  always @(*) begin
    if (init_reg) assume (rst);
    assume (gap_reg <= MAX_GAP);
    assume (tick || gap_reg < MAX_GAP);
  end

  // ticks and cycles since the state was last entered, a timeout re-entering COARSE included
  reg [3:0] state_last_reg = 4'd0;
  reg [15:0] ticks_reg = 16'd0;
  reg [15:0] cycles_reg = 16'd0;
  reg rst_last_reg = 1'b1;
  wire entered = state != state_last_reg || evt_seq_timeout;
  wire [15:0] ticks = entered ? 16'd0 : ticks_reg;
  wire [15:0] cycles = entered ? 16'd0 : cycles_reg;

  always @(posedge clk) begin
    state_last_reg <= state;
    rst_last_reg   <= rst;
    if (rst) begin
      ticks_reg  <= 16'd0;
      cycles_reg <= 16'd0;
    end else begin
      ticks_reg  <= ticks + tick;
      cycles_reg <= cycles + 16'd1;
    end
  end

  always @(posedge clk) begin
    if (!init_reg && !rst_last_reg) begin
      a_state_defined : assert (state <= 4'd8);
      a_ticks_bound : assert (!timed || ticks <= TICK_BOUND);
      a_cycles_bound : assert (!timed || cycles <= CYCLE_BOUND);
      a_scale_gate : assert (!timed || (own_words[5] && own_value[191:160] == 32'd0));
      a_idle_owns_nothing : assert (state != 4'd0 || own_words == 0);
      a_qam_dd_with_rde : assert (own_qam_dd == (own_mode == 2'd3));
      a_qam_dd_states : assert (!(own_words[`DSC_OWN_EQ_CTRL] && own_qam_dd) || decided);
    end
    if (!init_reg && !rst) begin
      c_timeout : cover (evt_seq_timeout);
      c_clock : cover (state == 4'd4);
    end
    if (!init_reg && rst_last_reg) begin
      a_reset_idle : assert (state == 4'd0 && own_words == 0);
    end
  end

endmodule
