`include "dsc_defs.vh"
`include "dsc_regs.vh"

// simulation only: the synthesis front end rejects concurrent assertions
`ifndef SYNTHESIS

module dsc_ctrl_seq_chk #(
    parameter P = 160,
    parameter N = 2048,
    parameter TIMEOUT_MAX = 65535
) (
    input                       clk,
    input                       rst,
    input                       tick,
    input                       step,
    input [                3:0] state_reg,
    input [               15:0] age_reg,
    input [               15:0] timeout_blocks,
    input                       enter,
    input [                3:0] state_next,
    input                       format_16qam,
    input [                3:0] pos_reg,
    input [   `DSC_NUM_OWN-1:0] own_words,
    input [32*`DSC_NUM_OWN-1:0] own_value,
    input                       sweep_start,
    input                       cand_applied,
    input                       sweep_abort,
    input                       lol,
    input                       timing_hold,
    input                       evt_seq_timeout,
    input                       evt_loss_of_lock,
    input                       timeout,
    input                       cd_prov,
    input                       fallback_enable,
    input                       fallback_reg,
    input                       abort_now,
    input                       started_reg
);

  /* verilator lint_off UNUSEDPARAM */
  `include "dsc_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_COARSE = 4'd1;
  localparam [3:0] ST_CD_SET = 4'd2;
  localparam [3:0] ST_SWEEP = 4'd3;
  localparam [3:0] ST_CLOCK = 4'd4;
  localparam [3:0] ST_CMA = 4'd5;
  localparam [3:0] ST_DD = 4'd6;
  localparam [3:0] ST_CARRIER = 4'd7;
  localparam [3:0] ST_TRACK = 4'd8;
  localparam integer TICK_BOUND = 10 * TIMEOUT_MAX;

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

  wire timed = state_reg != ST_IDLE && state_reg != ST_TRACK;

  // ticks since the state was entered, a timeout re-entry included
  reg [3:0] state_last_reg;
  reg [31:0] ticks_reg;
  wire entered = state_reg != state_last_reg || evt_seq_timeout;
  wire [31:0] ticks = entered ? 32'd0 : ticks_reg;

  always @(posedge clk) begin
    state_last_reg <= state_reg;
    if (rst) begin
      ticks_reg <= 32'd0;
    end else begin
      ticks_reg <= ticks + {31'd0, tick};
    end
  end

  a_state_defined :
  assert property (state_reg <= ST_TRACK);

  a_progress :
  assert property (timed |-> ticks <= TICK_BOUND);

  // a commit can lower the timeout below the age, so the age is compared with
  // the timeout of the step tick that counted it
  a_age_below_timeout :
  assert property (step && timed && !enter |=> age_reg < $past(timeout_blocks));

  a_timeout_taken :
  assert property (step && timed && {1'b0, age_reg} + 17'd1 >= {1'b0, timeout_blocks} |-> enter);

  a_step_position :
  assert property (step |-> tick && pos_reg == LATCH_POS[3:0]);

  a_state_at_step :
  assert property (!step |=> $stable(state_reg));

  a_owned_at_step :
  assert property (!step |=> $stable(own_words) && $stable(own_value));

  a_idle_owns_nothing :
  assert property (state_reg == ST_IDLE |-> own_words == 0);

  a_scale_gate :
  assert property (timed |-> own_words[`DSC_OWN_DEMAP_SCALE] &&
      own_value[32*`DSC_OWN_DEMAP_SCALE+:32] == 32'd0);

  // 16QAM grid decisions
  localparam integer EQ_BASE = 32 * `DSC_OWN_EQ_CTRL;
  wire [1:0] own_mode = own_value[EQ_BASE+:2];
  wire own_qam_dd = own_value[EQ_BASE+`DSC_EQ_CTRL_QAM_DD];

  a_qam_dd_with_rde :
  assert property (own_qam_dd == (own_mode == 2'd3));

  a_qam_dd_states :
  assert property (own_words[`DSC_OWN_EQ_CTRL] && own_qam_dd |->
      state_reg == 4'd6 || state_reg == 4'd7 || state_reg == ST_TRACK);

  a_qam_dd_at_dd_entry :
  assert property (step && enter && state_next == 4'd6 |=> own_qam_dd == $past(format_16qam));

  a_qam_dd_kept :
  assert property (step && !enter && (state_reg == 4'd6 || state_reg == 4'd7 ||
      state_reg == ST_TRACK) |=> $stable(
      own_qam_dd
  ));

  a_reset_idle :
  assert property (disable iff (!reset_seen) rst |=> state_reg == ST_IDLE && own_words == 0);

  a_hold_in_acquisition :
  assert property (timing_hold |-> state_reg == 4'd1 || state_reg == 4'd2 || state_reg == 4'd3);

  // strobes last one tick and events one cycle
  a_sweep_start_tick :
  assert property (sweep_start && tick |=> !sweep_start);

  a_cand_applied_tick :
  assert property (cand_applied && tick |=> !cand_applied);

  a_sweep_abort_tick :
  assert property (sweep_abort && tick |=> !sweep_abort);

  a_lol_tick :
  assert property (lol && tick |=> !lol);

  a_timeout_pulse :
  assert property (evt_seq_timeout |-> $past(step) ##1 !evt_seq_timeout);

  a_loss_pulse :
  assert property (evt_loss_of_lock |-> $past(step) && $past(state_reg) == ST_TRACK);

  // test plan cover points

  // progress flags, cleared by reset, because a repetition operator is not used
  reg fallback_taken_reg;
  reg fallback_swept_reg;
  reg lock_lost_reg;

  always @(posedge clk) begin
    if (rst) begin
      fallback_taken_reg <= 1'b0;
      fallback_swept_reg <= 1'b0;
      lock_lost_reg <= 1'b0;
    end else begin
      if (step && timeout && cd_prov && fallback_enable && state_reg != ST_SWEEP)
        fallback_taken_reg <= 1'b1;
      if (step && fallback_taken_reg && state_reg == ST_SWEEP && state_next == ST_CLOCK)
        fallback_swept_reg <= 1'b1;
      if (evt_loss_of_lock) lock_lost_reg <= 1'b1;
    end
  end

  c_timeout_coarse :
  cover property (step && timeout && state_reg == ST_COARSE);

  c_timeout_cd_set :
  cover property (step && timeout && state_reg == ST_CD_SET);

  c_timeout_sweep :
  cover property (step && timeout && state_reg == ST_SWEEP);

  c_timeout_clock :
  cover property (step && timeout && state_reg == ST_CLOCK);

  c_timeout_cma :
  cover property (step && timeout && state_reg == ST_CMA);

  c_timeout_dd :
  cover property (step && timeout && state_reg == ST_DD);

  c_timeout_carrier :
  cover property (step && timeout && state_reg == ST_CARRIER);

  // a provisioned CD that never locks times out, the fallback sweeps and the sweep locks
  c_fallback_sweep_to_track :
  cover property (step && fallback_swept_reg && fallback_reg && state_reg == ST_CARRIER && state_next == ST_TRACK);

  // a sweep that the estimator has started, left by a timeout
  c_sweep_aborted :
  cover property (abort_now && started_reg && timeout);

  c_loss_of_lock :
  cover property (evt_loss_of_lock);

  c_reacquired_after_loss :
  cover property (step && lock_lost_reg && state_reg == ST_CARRIER && state_next == ST_TRACK);

endmodule

bind dsc_ctrl_seq dsc_ctrl_seq_chk #(
    .P          (P),
    .N          (N),
    .TIMEOUT_MAX(TIMEOUT_MAX)
) u_dsc_ctrl_seq_chk (.*);

`endif
