`include "dsc_defs.vh"
`include "dsc_regs.vh"

module dsc_ctrl_seq #(
    parameter P = 160,
    parameter N = 2048,
    parameter TIMEOUT_MAX = 65535
) (
    input                        clk,
    input                        rst,
    input                        tick,
    input  [               31:0] cfg_seq_ctrl,
    input  [               31:0] cfg_seq_cd,
    input  [               31:0] cfg_seq_timeout_a,
    input  [               31:0] cfg_seq_timeout_b,
    input  [               31:0] cfg_seq_timeout_c,
    input  [               31:0] cfg_seq_timeout_d,
    input  [               31:0] cfg_seq_dwell,
    input  [               31:0] cfg_seq_lock,
    input  [               31:0] cfg_seq_lol,
    input  [               31:0] cfg_demap_ctrl,
    input                        own_in_force,
    output [   `DSC_NUM_OWN-1:0] own_words,
    output [32*`DSC_NUM_OWN-1:0] own_value,
    input                        tone_valid,
    input  [               11:0] tone_delta,
    output                       sweep_start,
    input                        cand_valid,
    input  [               17:0] cand_cd,
    output                       cand_applied,
    output [               31:0] cand_block,
    output                       sweep_abort,
    input                        sweep_done,
    input  [               17:0] sweep_cd,
    input                        timing_lock,
    output                       timing_hold,
    output                       timing_enable,
    input  [               15:0] eq_reinit_count,
    input                        mon_valid,
    input  [               15:0] mon_evm_x,
    input  [               15:0] mon_evm_y,
    input  [                7:0] mon_slips,
    input  [               23:0] mon_scale,
    output                       lol,
    input                        stat_read_valid,
    input  [                5:0] stat_read_index,
    output [           32*6-1:0] stat_seq,
    output                       evt_seq_timeout,
    output                       evt_loss_of_lock
);

  /* verilator lint_off UNUSEDPARAM */
  `include "dsc_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam STATE_W = 4;
  localparam [STATE_W-1:0] ST_IDLE = 4'd0;
  localparam [STATE_W-1:0] ST_COARSE = 4'd1;
  localparam [STATE_W-1:0] ST_CD_SET = 4'd2;
  localparam [STATE_W-1:0] ST_SWEEP = 4'd3;
  localparam [STATE_W-1:0] ST_CLOCK = 4'd4;
  localparam [STATE_W-1:0] ST_CMA = 4'd5;
  localparam [STATE_W-1:0] ST_DD = 4'd6;
  localparam [STATE_W-1:0] ST_CARRIER = 4'd7;
  localparam [STATE_W-1:0] ST_TRACK = 4'd8;

  localparam POS_W = 4;
  localparam [POS_W-1:0] STEP_POS = LATCH_POS[POS_W-1:0];
  localparam [POS_W-1:0] LAST_POS = 4'd9;
  localparam COUNT_W = 16;
  localparam [COUNT_W-1:0] COUNT_LIMIT = TIMEOUT_MAX[COUNT_W-1:0];
  localparam WINDOWS_W = 8;
  localparam CD_W = 18;
  localparam DELTA_W = 12;
  localparam NCO_W = 20;
  localparam SCALE_W = 24;
  localparam NCO_SHIFT = 21 - LOG2N;
  localparam WORDS_W = 32;

  localparam [1:0] MODE_HOLD = 2'd0;
  localparam [1:0] MODE_CMA = 2'd1;
  localparam [1:0] MODE_DD = 2'd2;
  localparam [1:0] MODE_RDE = 2'd3;

  localparam [5:0] STAT_TIMEOUT_COUNT = `DSC_STAT_SEQ_TIMEOUT_COUNT;

  // fields
  wire                 enable = cfg_seq_ctrl[`DSC_SEQ_CTRL_ENABLE];
  wire                 cd_prov = cfg_seq_ctrl[`DSC_SEQ_CTRL_CD_PROV];
  wire                 fallback_enable = cfg_seq_ctrl[`DSC_SEQ_CTRL_FALLBACK];
  wire                 scale_auto = cfg_seq_ctrl[`DSC_SEQ_CTRL_SCALE_AUTO];
  wire                 format_16qam = cfg_demap_ctrl[`DSC_DEMAP_CTRL_FORMAT];
  wire [     CD_W-1:0] provisioned_cd = cfg_seq_cd[`DSC_SEQ_CD_CD];
  wire [  COUNT_W-1:0] dwell_cma = cfg_seq_dwell[15:0];
  wire [  COUNT_W-1:0] dwell_dd = cfg_seq_dwell[31:16];
  wire [         15:0] lock_evm = cfg_seq_lock[`DSC_SEQ_LOCK_EVM];
  wire [WINDOWS_W-1:0] lock_windows = cfg_seq_lock[`DSC_SEQ_LOCK_WINDOWS];
  wire [WINDOWS_W-1:0] slip_limit = cfg_seq_lock[`DSC_SEQ_LOCK_SLIPS];
  wire [         15:0] lol_evm = cfg_seq_lol[`DSC_SEQ_LOL_EVM];
  wire [WINDOWS_W-1:0] lol_windows = cfg_seq_lol[`DSC_SEQ_LOL_WINDOWS];

  // word position and step tick
  reg  [    POS_W-1:0] pos_reg;
  wire                 step = tick & (pos_reg == STEP_POS);

  always @(posedge clk) begin
    if (rst) begin
      pos_reg <= {POS_W{1'b0}};
    end else if (tick) begin
      pos_reg <= (pos_reg == LAST_POS) ? {POS_W{1'b0}} : pos_reg + 1'b1;
    end
  end

  // collected inputs
  reg                  tone_flag_reg;
  reg  [  DELTA_W-1:0] tone_value_reg;
  reg                  cand_flag_reg;
  reg  [     CD_W-1:0] cand_value_reg;
  reg                  done_flag_reg;
  reg  [     CD_W-1:0] done_value_reg;
  reg                  mon_flag_reg;
  reg  [         15:0] mon_evm_x_reg;
  reg  [         15:0] mon_evm_y_reg;
  reg  [WINDOWS_W-1:0] mon_slips_reg;
  reg  [  SCALE_W-1:0] mon_scale_reg;
  reg                  reinit_flag_reg;
  reg  [         15:0] reinit_last_reg;

  wire                 tone_seen = tone_flag_reg | tone_valid;
  wire [  DELTA_W-1:0] tone_value = tone_valid ? tone_delta : tone_value_reg;
  wire                 cand_seen = cand_flag_reg | cand_valid;
  wire [     CD_W-1:0] cand_value = cand_valid ? cand_cd : cand_value_reg;
  wire                 done_seen = done_flag_reg | sweep_done;
  wire [     CD_W-1:0] done_value = sweep_done ? sweep_cd : done_value_reg;
  wire                 mon_seen = mon_flag_reg | mon_valid;
  wire [         15:0] evm_x = mon_valid ? mon_evm_x : mon_evm_x_reg;
  wire [         15:0] evm_y = mon_valid ? mon_evm_y : mon_evm_y_reg;
  wire [WINDOWS_W-1:0] slips = mon_valid ? mon_slips : mon_slips_reg;
  wire [  SCALE_W-1:0] newest_scale = mon_valid ? mon_scale : mon_scale_reg;
  wire                 reinit_seen = reinit_flag_reg | (eq_reinit_count != reinit_last_reg);

  always @(posedge clk) begin
    if (rst) begin
      tone_flag_reg   <= 1'b0;
      tone_value_reg  <= {DELTA_W{1'b0}};
      cand_flag_reg   <= 1'b0;
      cand_value_reg  <= {CD_W{1'b0}};
      done_flag_reg   <= 1'b0;
      done_value_reg  <= {CD_W{1'b0}};
      mon_flag_reg    <= 1'b0;
      mon_evm_x_reg   <= 16'd0;
      mon_evm_y_reg   <= 16'd0;
      mon_slips_reg   <= {WINDOWS_W{1'b0}};
      mon_scale_reg   <= {SCALE_W{1'b0}};
      reinit_flag_reg <= 1'b0;
      reinit_last_reg <= 16'd0;
    end else if (tick) begin
      tone_flag_reg   <= tone_seen & ~step;
      tone_value_reg  <= tone_value;
      cand_flag_reg   <= cand_seen & ~step;
      cand_value_reg  <= cand_value;
      done_flag_reg   <= done_seen & ~step;
      done_value_reg  <= done_value;
      mon_flag_reg    <= mon_seen & ~step;
      mon_evm_x_reg   <= evm_x;
      mon_evm_y_reg   <= evm_y;
      mon_slips_reg   <= slips;
      mon_scale_reg   <= newest_scale;
      reinit_flag_reg <= reinit_seen & ~step;
      reinit_last_reg <= eq_reinit_count;
    end
  end

  // state
  reg [  STATE_W-1:0] state_reg;
  reg [  COUNT_W-1:0] age_reg;
  reg                 settled_reg;
  reg [  COUNT_W-1:0] dwell_reg;
  reg [WINDOWS_W-1:0] windows_reg;
  reg                 fallback_reg;
  reg                 started_reg;
  reg                 cand_wait_reg;
  reg [  DELTA_W-1:0] delta_reg;

  // owned values
  reg [     CD_W-1:0] own_cd_reg;
  reg [  DELTA_W-1:0] own_delta_reg;
  reg [          1:0] own_mode_reg;
  reg                 own_preload_reg;
  reg [    NCO_W-1:0] own_nco_reg;
  reg [  SCALE_W-1:0] own_scale_reg;
  reg                 own_scale_word_reg;

  // timeout of the current state, limited to 1 to TIMEOUT_MAX
  reg [  COUNT_W-1:0] timeout_field;

  always @(*) begin
    case (state_reg)
      ST_COARSE: timeout_field = cfg_seq_timeout_a[15:0];
      ST_CD_SET: timeout_field = cfg_seq_timeout_a[31:16];
      ST_SWEEP:  timeout_field = cfg_seq_timeout_b[15:0];
      ST_CLOCK:  timeout_field = cfg_seq_timeout_b[31:16];
      ST_CMA:    timeout_field = cfg_seq_timeout_c[15:0];
      ST_DD:     timeout_field = cfg_seq_timeout_c[31:16];
      default:   timeout_field = cfg_seq_timeout_d[15:0];
    endcase
  end

  wire [COUNT_W-1:0] timeout_floor = (timeout_field == {COUNT_W{1'b0}}) ? 16'd1 : timeout_field;
  wire [COUNT_W-1:0] timeout_blocks;

  generate
    if (TIMEOUT_MAX < 65535) begin : g_limit
      assign timeout_blocks = (timeout_floor > COUNT_LIMIT) ? COUNT_LIMIT : timeout_floor;
    end else begin : g_full
      assign timeout_blocks = timeout_floor;
    end
  endgenerate

  // step decisions
  wire settled = settled_reg | own_in_force;
  wire [COUNT_W-1:0] dwell_next = dwell_reg + {{(COUNT_W - 1) {1'b0}}, settled};
  wire [COUNT_W-1:0] dwell_cma_min = (dwell_cma == {COUNT_W{1'b0}}) ? 16'd1 : dwell_cma;
  wire [COUNT_W-1:0] dwell_dd_min = (dwell_dd == {COUNT_W{1'b0}}) ? 16'd1 : dwell_dd;
  wire [WINDOWS_W-1:0] lock_windows_min = (lock_windows == {WINDOWS_W{1'b0}}) ? 8'd1 : lock_windows;
  wire [WINDOWS_W-1:0] lol_windows_min = (lol_windows == {WINDOWS_W{1'b0}}) ? 8'd1 : lol_windows;
  wire window_good = (evm_x <= lock_evm) & (evm_y <= lock_evm) & (slips <= slip_limit);
  wire window_bad = (evm_x > lol_evm) | (evm_y > lol_evm) | (slips > slip_limit);
  wire window_counted = settled & mon_seen;
  wire [WINDOWS_W-1:0] good_next = window_good ? windows_reg + 1'b1 : {WINDOWS_W{1'b0}};
  wire [WINDOWS_W-1:0] bad_next = window_bad ? windows_reg + 1'b1 : {WINDOWS_W{1'b0}};
  wire [COUNT_W-1:0] age_next = age_reg + 1'b1;

  reg go;
  reg [STATE_W-1:0] go_state;
  reg loss;
  reg take_delta;
  reg take_sweep;

  always @(*) begin
    go         = 1'b0;
    go_state   = state_reg;
    loss       = 1'b0;
    take_delta = 1'b0;
    take_sweep = 1'b0;
    case (state_reg)
      ST_IDLE: begin
        go       = enable;
        go_state = ST_COARSE;
      end
      ST_COARSE: begin
        go         = settled & tone_seen;
        take_delta = go;
        go_state   = (cd_prov & ~fallback_reg) ? ST_CD_SET : ST_SWEEP;
      end
      ST_CD_SET: begin
        go       = settled;
        go_state = ST_CLOCK;
      end
      ST_SWEEP: begin
        go         = settled & started_reg & done_seen;
        take_sweep = go;
        go_state   = ST_CLOCK;
      end
      ST_CLOCK: begin
        go       = settled & timing_lock;
        go_state = ST_CMA;
      end
      ST_CMA: begin
        go       = settled & (dwell_next >= dwell_cma_min);
        go_state = ST_DD;
      end
      ST_DD: begin
        go       = reinit_seen | (settled & (dwell_next >= dwell_dd_min));
        go_state = reinit_seen ? ST_CMA : ST_CARRIER;
      end
      ST_CARRIER: begin
        go       = reinit_seen | (window_counted & (good_next >= lock_windows_min));
        go_state = reinit_seen ? ST_CMA : ST_TRACK;
      end
      ST_TRACK: begin
        loss = reinit_seen | ~timing_lock | (window_counted & (bad_next >= lol_windows_min));
        go = loss;
        go_state = ST_COARSE;
      end
      default: begin
        go       = 1'b1;
        go_state = ST_IDLE;
      end
    endcase

    // a disable at the same step tick wins, so no result of the state is taken
    if (!enable) begin
      go         = state_reg != ST_IDLE;
      go_state   = ST_IDLE;
      loss       = 1'b0;
      take_delta = 1'b0;
      take_sweep = 1'b0;
    end
  end

  wire timed_state = (state_reg != ST_IDLE) & (state_reg != ST_TRACK);
  wire timeout = enable & timed_state & ~go & (age_next >= timeout_blocks);
  wire enter = go | timeout;
  wire [STATE_W-1:0] state_next = timeout ? ST_COARSE : go ? go_state : state_reg;
  wire acquiring_start = (state_reg == ST_IDLE) | loss;

  // delta to nco frequency, 2^21/N per bin
  wire signed [WORDS_W-1:0] delta_wide = {
    {(WORDS_W - DELTA_W) {tone_value[DELTA_W-1]}}, tone_value
  };
  wire signed [WORDS_W-1:0] nco_wide = delta_wide <<< NCO_SHIFT;
  wire [NCO_W-1:0] nco_of_delta = (nco_wide > $signed(
      32'sd524287
  )) ? 20'h7FFFF : (nco_wide < $signed(
      -32'sd524288
  )) ? 20'h80000 : nco_wide[NCO_W-1:0];

  always @(posedge clk) begin
    if (rst) begin
      state_reg     <= ST_IDLE;
      age_reg       <= {COUNT_W{1'b0}};
      settled_reg   <= 1'b0;
      dwell_reg     <= {COUNT_W{1'b0}};
      windows_reg   <= {WINDOWS_W{1'b0}};
      fallback_reg  <= 1'b0;
      started_reg   <= 1'b0;
      cand_wait_reg <= 1'b0;
    end else if (step) begin
      if (enter) begin
        state_reg     <= state_next;
        age_reg       <= {COUNT_W{1'b0}};
        settled_reg   <= 1'b0;
        dwell_reg     <= {COUNT_W{1'b0}};
        windows_reg   <= {WINDOWS_W{1'b0}};
        started_reg   <= 1'b0;
        cand_wait_reg <= 1'b0;
      end else begin
        age_reg     <= timed_state ? age_next : age_reg;
        settled_reg <= settled;
        dwell_reg   <= dwell_next;
        if (window_counted && state_reg == ST_CARRIER) begin
          windows_reg <= good_next;
        end else if (window_counted && state_reg == ST_TRACK) begin
          windows_reg <= bad_next;
        end
        if (state_reg == ST_SWEEP) begin
          started_reg <= started_reg | settled;
          if (started_reg && cand_seen) begin
            cand_wait_reg <= 1'b1;
          end else if (cand_wait_reg && own_in_force) begin
            cand_wait_reg <= 1'b0;
          end
        end
      end

      if (!enable) begin
        fallback_reg <= 1'b0;
      end else if (timeout && cd_prov && fallback_enable) begin
        fallback_reg <= 1'b1;
      end
    end
  end

  // owned values of the next state
  wire next_active = state_next != ST_IDLE;
  wire next_track = state_next == ST_TRACK;

  always @(posedge clk) begin
    if (rst) begin
      own_cd_reg         <= {CD_W{1'b0}};
      own_delta_reg      <= {DELTA_W{1'b0}};
      own_mode_reg       <= MODE_HOLD;
      own_preload_reg    <= 1'b1;
      own_nco_reg        <= {NCO_W{1'b0}};
      own_scale_reg      <= {SCALE_W{1'b0}};
      own_scale_word_reg <= 1'b0;
      delta_reg          <= {DELTA_W{1'b0}};
    end else if (step) begin
      if (enter) begin
        case (state_next)
          ST_COARSE: begin
            own_delta_reg   <= {DELTA_W{1'b0}};
            own_nco_reg     <= {NCO_W{1'b0}};
            own_mode_reg    <= MODE_HOLD;
            own_preload_reg <= 1'b1;
          end
          ST_CD_SET: begin
            own_cd_reg <= provisioned_cd;
          end
          ST_CMA: begin
            own_mode_reg    <= MODE_CMA;
            own_preload_reg <= 1'b1;
          end
          ST_DD: begin
            own_mode_reg    <= format_16qam ? MODE_RDE : MODE_DD;
            own_preload_reg <= 1'b0;
          end
          default: ;
        endcase
      end

      if (take_delta) begin
        delta_reg     <= tone_value;
        own_delta_reg <= tone_value;
        own_nco_reg   <= nco_of_delta;
      end

      if (take_sweep) begin
        own_cd_reg <= done_value;
      end else if (!enter && state_reg == ST_SWEEP && started_reg && cand_seen) begin
        own_cd_reg <= cand_value;
      end

      if (next_track && (enter || mon_seen)) begin
        own_scale_reg <= newest_scale;
      end else if (!next_track) begin
        own_scale_reg <= {SCALE_W{1'b0}};
      end
      own_scale_word_reg <= next_active & ~(next_track & ~scale_auto);
    end
  end

  wire active = state_reg != ST_IDLE;

  // grid decisions come with the 16QAM mode of DD and stay with it
  wire own_qam_dd = own_mode_reg == MODE_RDE;

  assign own_words = {own_scale_word_reg, {(`DSC_NUM_OWN - 1) {active}}};
  assign own_value = {
    {4'd0, own_scale_reg[23:12], 4'd0, own_scale_reg[11:0]},
    {{(32 - NCO_W) {1'b0}}, own_nco_reg},
    {30'd0, own_preload_reg, 1'b0},
    {29'd0, own_qam_dd, own_mode_reg},
    {{(32 - DELTA_W) {1'b0}}, own_delta_reg},
    {{(32 - CD_W) {1'b0}}, own_cd_reg}
  };

  // strobes and level outputs, set at a step tick
  reg sweep_start_reg;
  reg sweep_abort_reg;
  reg cand_applied_reg;
  reg [WORDS_W-1:0] cand_block_reg;
  reg [WORDS_W-1:0] steps_reg;
  reg lol_reg;
  reg timing_hold_reg;
  reg timing_enable_reg;
  reg in_force_seen_reg;
  reg evt_timeout_reg;
  reg evt_loss_reg;

  wire start_now = step & ~enter & (state_reg == ST_SWEEP) & ~started_reg & settled;
  wire applied_now = step & ~enter & (state_reg == ST_SWEEP) & cand_wait_reg & own_in_force &
      ~(started_reg & cand_seen);
  wire abort_now = step & enter & (state_reg == ST_SWEEP) & ~take_sweep;
  wire hold_next = (state_next == ST_COARSE) | (state_next == ST_CD_SET) | (state_next == ST_SWEEP);

  always @(posedge clk) begin
    if (rst) begin
      sweep_start_reg   <= 1'b0;
      sweep_abort_reg   <= 1'b0;
      cand_applied_reg  <= 1'b0;
      cand_block_reg    <= {WORDS_W{1'b0}};
      steps_reg         <= {WORDS_W{1'b0}};
      lol_reg           <= 1'b0;
      timing_hold_reg   <= 1'b0;
      timing_enable_reg <= 1'b0;
      in_force_seen_reg <= 1'b0;
    end else if (tick) begin
      sweep_start_reg  <= start_now;
      sweep_abort_reg  <= abort_now;
      cand_applied_reg <= applied_now;
      lol_reg          <= step & loss;
      if (step) begin
        timing_hold_reg   <= hold_next;
        timing_enable_reg <= next_active;
        in_force_seen_reg <= own_in_force;
        steps_reg         <= steps_reg + 1'b1;
      end
      // the step tick of hop k is the latch word of block k + 1
      if (applied_now) begin
        cand_block_reg <= steps_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      evt_timeout_reg <= 1'b0;
      evt_loss_reg    <= 1'b0;
    end else begin
      evt_timeout_reg <= step & timeout;
      evt_loss_reg    <= step & loss;
    end
  end

  assign sweep_start      = sweep_start_reg;
  assign sweep_abort      = sweep_abort_reg;
  assign cand_block       = cand_block_reg;
  assign cand_applied     = cand_applied_reg;
  assign lol              = lol_reg;
  assign timing_hold      = timing_hold_reg;
  assign timing_enable    = timing_enable_reg;
  assign evt_seq_timeout  = evt_timeout_reg;
  assign evt_loss_of_lock = evt_loss_reg;

  // acquisition time
  reg [WORDS_W-1:0] acquire_words_reg;
  reg [WORDS_W-1:0] lock_words_reg;
  reg               sweep_valid_reg;
  reg [   CD_W-1:0] sweep_cd_reg;

  always @(posedge clk) begin
    if (rst) begin
      acquire_words_reg <= {WORDS_W{1'b0}};
      lock_words_reg    <= {WORDS_W{1'b0}};
      sweep_valid_reg   <= 1'b0;
      sweep_cd_reg      <= {CD_W{1'b0}};
    end else if (tick) begin
      if (step && enter && acquiring_start) begin
        acquire_words_reg <= {WORDS_W{1'b0}};
      end else if (acquire_words_reg != {WORDS_W{1'b1}}) begin
        acquire_words_reg <= acquire_words_reg + 1'b1;
      end
      if (step && enter && next_track) begin
        lock_words_reg <= acquire_words_reg + 1'b1;
      end
      if (step && take_sweep) begin
        sweep_valid_reg <= 1'b1;
        sweep_cd_reg    <= done_value;
      end
    end
  end

  // timeout counter, saturating, cleared by a read
  reg  [COUNT_W-1:0] timeout_count_reg;
  wire               count_clear = stat_read_valid & (stat_read_index == STAT_TIMEOUT_COUNT);
  wire [COUNT_W-1:0] count_base = count_clear ? {COUNT_W{1'b0}} : timeout_count_reg;
  wire               count_step = step & timeout & (count_base != {COUNT_W{1'b1}});

  always @(posedge clk) begin
    if (rst) begin
      timeout_count_reg <= {COUNT_W{1'b0}};
    end else begin
      timeout_count_reg <= count_base + {{(COUNT_W - 1) {1'b0}}, count_step};
    end
  end

  // status words 0x2C0 to 0x2D4
  assign stat_seq[31:0] = {
    24'd0, in_force_seen_reg, timing_hold_reg, settled_reg, fallback_reg, state_reg
  };
  assign stat_seq[63:32] = {16'd0, timeout_count_reg};
  assign stat_seq[95:64] = {{(32 - DELTA_W) {1'b0}}, delta_reg};
  assign stat_seq[127:96] = {sweep_valid_reg, {(31 - CD_W) {1'b0}}, sweep_cd_reg};
  assign stat_seq[159:128] = {{(32 - CD_W) {1'b0}}, own_cd_reg};
  assign stat_seq[191:160] = lock_words_reg;

  // fields outside the sequencer's use
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_fields = &{1'b0, cfg_seq_ctrl[31:4], cfg_seq_cd[31:18], cfg_seq_timeout_d[31:16],
      cfg_seq_lol[31:24], cfg_demap_ctrl[31:1]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
