`include "dsc_defs.vh"

module dsc_cpr_slip #(
    parameter NG = 20
) (
    input              clk,
    input              rst,
    input              tick,
    input              s_valid,
    input  [      3:0] s_shift,
    input  [NG*14-1:0] s_phase,
    input              s_next_valid,
    input  [     19:0] s_next_freq,
    output             m_slip,
    output [     15:0] m_count,
    output [     13:0] m_phase
);

  localparam signed [13:0] LIMIT = 14'sd512;
  localparam signed [13:0] RETURN = 14'sd256;
  localparam [21:0] SLOPE_MAX = 22'h01_FFFF;
  localparam [21:0] SLOPE_MIN = 22'h3E_0000;
  localparam [6:0] LOST_LAST = 7'd127;
  localparam [1:0] SEED_PHASE = 2'd0;
  localparam [1:0] SEED_SLOPE = 2'd1;
  localparam [1:0] TRACKING = 2'd2;
  localparam integer STEP_GAIN_INT = 4 * NG;
  localparam [21:0] STEP_GAIN = STEP_GAIN_INT[21:0];

  // slope beyond its limit as {above, below}, from bits 21 to 17
  function [1:0] beyond;
    input [4:0] top;
    begin
      beyond = {!top[4] && top[3:0] != 4'd0, top[4] && top[3:0] != 4'hF};
    end
  endfunction

  reg [1:0] state_reg;
  reg [21:0] track_reg;
  reg [21:0] slope_reg;
  reg [21:0] error_reg;
  reg outside_reg;
  reg [6:0] lost_reg;
  reg [15:0] count_reg;
  reg [13:0] phase_reg;
  reg [19:0] freq_last_reg;
  reg [21:0] step_reg;

  // nco frequency step of the next word, formed the tick before the track takes it
  wire [21:0] freq_change = {{2{s_next_freq[19]}}, s_next_freq} - {{2{freq_last_reg[19]}}, freq_last_reg};

  always @(posedge clk) begin
    if (rst) freq_last_reg <= 20'd0;
    else if (tick && s_next_valid) freq_last_reg <= s_next_freq;
  end

  always @(posedge clk) begin
    if (tick) step_reg <= freq_change * STEP_GAIN;
  end

  wire tracking = state_reg == TRACKING;

  // the step is fed forward from the third valid word on
  wire [21:0] step = tracking ? step_reg : 22'd0;
  wire [21:0] track_lowered = track_reg - step;
  wire [21:0] slope_lowered = slope_reg - step;

  wire [13:0] last = s_phase[(NG-1)*14+:14];
  wire [21:0] error = {last, 8'd0} - track_lowered;

  // rounded shifts of the previous error; the rounding bit enters as a carry
  wire signed [31:0] previous = {{10{error_reg[21]}}, error_reg};
  wire [4:0] slope_shift = {s_shift, 1'b1};
  // the steps are taken modulo 2^22 like the track
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [31:0] slope_step = previous >>> slope_shift;
  wire signed [31:0] track_step = previous >>> s_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  wire slope_round = previous[slope_shift-5'd1];
  wire track_round = (s_shift != 4'd0) && previous[{1'b0, s_shift}-5'd1];

  // slope limit, with the track summed for the free and both limited slopes
  // beside the check, so only a select follows it on the one-cycle loop
  wire [21:0] slope_sum = slope_lowered + slope_step[21:0] + {21'd0, slope_round};
  wire [1:0] slope_beyond = beyond(slope_sum[21:17]);
  wire slope_high = slope_beyond[1];
  wire slope_low = slope_beyond[0];
  wire [21:0] slope_next = slope_high ? SLOPE_MAX : slope_low ? SLOPE_MIN : slope_sum;

  wire [21:0] track_base = track_lowered + track_step[21:0] + {21'd0, track_round};
  wire [21:0] track_free = track_base + slope_sum;
  wire [21:0] track_high = track_base + SLOPE_MAX;
  wire [21:0] track_low = track_base + SLOPE_MIN;
  wire [21:0] track_next = slope_high ? track_high : slope_low ? track_low : track_free;

  // seed slope of the second word, limited like the update
  wire [1:0] seed_beyond = beyond(error[21:17]);
  wire [21:0] seed_slope = seed_beyond[1] ? SLOPE_MAX : seed_beyond[0] ? SLOPE_MIN : error;

  // distance of each group from the track
  wire [NG-1:0] group_near;

  genvar m;
  generate
    for (m = 0; m < NG; m = m + 1) begin : g_group
      wire signed [13:0] distance = s_phase[m*14+:14] - track_lowered[21:8];
      assign group_near[m] = distance <= RETURN && distance >= -RETURN;
    end
  endgenerate

  // only the predicted group can enter, because the phase search can put a
  // few groups inside a word up to an eighth of a turn off and back
  wire signed [13:0] last_distance = last - track_lowered[21:8];
  wire last_far = last_distance > LIMIT || last_distance < -LIMIT;

  wire enter = tracking && last_far;
  wire leave = tracking && &group_near;
  wire slip = tick && s_valid && enter && !outside_reg;

  // 128th tracked word in a row that leaves the outside flag set
  wire outside_next = enter || (outside_reg && !leave);
  wire lost = tracking && outside_next && lost_reg == LOST_LAST;

  always @(posedge clk) begin
    if (rst) begin
      state_reg   <= SEED_PHASE;
      track_reg   <= 22'd0;
      slope_reg   <= 22'd0;
      error_reg   <= 22'd0;
      outside_reg <= 1'b0;
      lost_reg    <= 7'd0;
      count_reg   <= 16'd0;
      phase_reg   <= 14'd0;
    end else if (tick && s_valid) begin
      case (state_reg)
        SEED_PHASE: begin
          track_reg <= {last, 8'd0};
          slope_reg <= 22'd0;
          error_reg <= 22'd0;
          state_reg <= SEED_SLOPE;
        end
        SEED_SLOPE: begin
          track_reg <= {last, 8'd0} + seed_slope;
          slope_reg <= seed_slope;
          error_reg <= 22'd0;
          state_reg <= TRACKING;
        end
        default: begin
          slope_reg <= slope_next;
          if (lost) begin
            track_reg <= {last, 8'd0} + slope_next;
            error_reg <= 22'd0;
          end else begin
            track_reg <= track_next;
            error_reg <= error;
          end
        end
      endcase

      if (enter) outside_reg <= 1'b1;
      else if (leave) outside_reg <= 1'b0;

      if (tracking) lost_reg <= outside_next && !lost ? lost_reg + 7'd1 : 7'd0;

      count_reg <= count_reg + {15'd0, slip};
      phase_reg <= last;
    end
  end

  assign m_slip  = slip;
  assign m_count = count_reg;
  assign m_phase = phase_reg;

endmodule
