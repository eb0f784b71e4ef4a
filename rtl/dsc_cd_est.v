`include "dsc_defs.vh"
`include "dsc_acq.vh"
`include "dsc_regs.vh"

module dsc_cd_est (
    input                        clk,
    input                        rst,
    input                        tick,
    input                        s_tone_valid,
    input  [   `DSC_BLOCK_W-1:0] s_tone_block,
    input  [`DSC_TONE_MAT_W-1:0] s_tone_narrow,
    input  [`DSC_TONE_MAT_W-1:0] s_tone_wide,
    input  [               31:0] cfg_cdest_ctrl,
    input  [               31:0] cfg_cdest_coarse,
    input  [               31:0] cfg_cdest_fine,
    input  [               31:0] cfg_cdest_center,
    input                        s_start,
    input                        s_abort,
    output                       m_req_valid,
    output [     `DSC_CDV_W-1:0] m_req_value,
    input                        s_ack_valid,
    input  [   `DSC_BLOCK_W-1:0] s_ack_block,
    output                       m_busy,
    output                       m_done,
    output [     `DSC_CDV_W-1:0] m_result,
    output [           32*3-1:0] stat_cdest,
    output                       evt_cdest_done
);

  localparam TONE_W = `DSC_TONE_W;
  localparam BLOCK_W = `DSC_BLOCK_W;
  localparam CDV_W = `DSC_CDV_W;
  localparam CAND_W = 27;
  localparam G_W = 16;
  localparam SQ_W = 2 * G_W;
  localparam BLOCK_E_W = SQ_W + 2;
  localparam ENERGY_W = 41;
  localparam FIT_W = ENERGY_W + 7;
  localparam FRACTION_W = 8;
  localparam [4:0] REFINE_LOAD = 5'd7;
  localparam [4:0] REFINE_LAST_BIT = 5'd15;
  localparam [4:0] REFINE_LAST = 5'd17;

  localparam signed [CAND_W-1:0] CDV_MAX = (1 << (CDV_W - 1)) - 1;
  localparam signed [CAND_W-1:0] CDV_MIN = -(1 << (CDV_W - 1));

  function [CDV_W-1:0] saturate_cd;
    input signed [CAND_W-1:0] value;
    begin
      if (value > CDV_MAX) saturate_cd = CDV_MAX[CDV_W-1:0];
      else if (value < CDV_MIN) saturate_cd = CDV_MIN[CDV_W-1:0];
      else saturate_cd = value[CDV_W-1:0];
    end
  endfunction

  // fields, taken when the sweep starts
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] ctrl_word = cfg_cdest_ctrl;
  wire [31:0] coarse_word = cfg_cdest_coarse;
  wire [31:0] fine_word = cfg_cdest_fine;
  wire [31:0] center_word = cfg_cdest_center;
  /* verilator lint_on UNUSEDSIGNAL */

  wire start = tick & s_start;
  wire abort = tick & s_abort & ~s_start;

  reg [5:0] flush_reg;
  reg [2:0] coarse_acc_reg;
  reg [2:0] fine_acc_reg;
  reg [4:0] coarse_shift_reg;
  reg [4:0] fine_shift_reg;
  reg [15:0] coarse_step_reg;
  reg [7:0] coarse_half_reg;
  reg [15:0] fine_step_reg;
  reg [7:0] fine_half_reg;
  reg signed [CDV_W-1:0] center_reg;
  reg [23:0] coarse_span_reg;
  reg [23:0] fine_span_reg;

  always @(posedge clk) begin
    if (start) begin
      flush_reg <= ctrl_word[`DSC_CDEST_CTRL_FLUSH];
      coarse_acc_reg <= ctrl_word[`DSC_CDEST_CTRL_COARSE_ACC];
      fine_acc_reg <= ctrl_word[`DSC_CDEST_CTRL_FINE_ACC];
      coarse_shift_reg <= ctrl_word[`DSC_CDEST_CTRL_COARSE_SHIFT];
      fine_shift_reg <= ctrl_word[`DSC_CDEST_CTRL_FINE_SHIFT];
      coarse_step_reg <= coarse_word[`DSC_CDEST_STEP];
      coarse_half_reg <= coarse_word[`DSC_CDEST_HALF];
      fine_step_reg <= fine_word[`DSC_CDEST_STEP];
      fine_half_reg <= fine_word[`DSC_CDEST_HALF];
      center_reg <= center_word[`DSC_CDEST_CENTER_CENTER];
    end
  end

  always @(posedge clk) begin
    if (tick) begin
      coarse_span_reg <= coarse_half_reg * coarse_step_reg;
      fine_span_reg   <= fine_half_reg * fine_step_reg;
    end
  end

  // sweep control
  reg busy_reg;
  reg fine_reg;
  reg done_reg;
  reg aborted_reg;
  reg waiting_reg;
  reg measuring_reg;
  reg [1:0] start_line_reg;
  reg [7:0] index_reg;
  reg [7:0] requested_index_reg;
  reg signed [CAND_W-1:0] candidate_reg;
  reg [BLOCK_W-1:0] threshold_reg;
  reg [7:0] count_reg;
  reg [ENERGY_W-1:0] energy_reg;
  reg [ENERGY_W-1:0] best_energy_reg;
  reg [CDV_W-1:0] best_value_reg;
  reg best_valid_reg;
  reg scored_reg;
  reg request_reg;
  reg req_valid_reg;
  reg [CDV_W-1:0] req_value_reg;
  reg done_pulse_reg;
  reg done_event_reg;
  reg [7:0] best_index_reg;
  reg [7*ENERGY_W-1:0] window_reg;
  reg [7:0] window_index_reg;
  reg [5:0] fit_line_reg;
  reg fit_valid_reg;
  reg fit_negative_reg;
  reg [FIT_W-1:0] fit_numerator_reg;
  reg [FIT_W-1:0] fit_denominator_reg;
  reg [4:0] refine_step_reg;

  wire ack = tick & s_ack_valid & waiting_reg & ~start & ~abort;
  wire [7:0] limit = 8'd1 << (fine_reg ? fine_acc_reg : coarse_acc_reg);
  wire [4:0] shift = fine_reg ? fine_shift_reg : coarse_shift_reg;

  // scoring pipeline, stage v: matrix of the pass and block check
  wire [BLOCK_W-1:0] block_distance = s_tone_block - threshold_reg;
  wire counts = measuring_reg & ~block_distance[BLOCK_W-1];

  reg [`DSC_TONE_MAT_W-1:0] matrix_reg;
  reg [5:0] counts_line;

  always @(posedge clk) begin
    if (tick & s_tone_valid) matrix_reg <= fine_reg ? s_tone_wide : s_tone_narrow;
  end

  always @(posedge clk) begin
    if (rst | start | abort) counts_line <= 6'd0;
    else if (tick) counts_line <= {counts_line[4:0], s_tone_valid & counts};
  end

  // v + 1: rounding to 16 bits
  reg [8*G_W-1:0] rounded_reg;

  genvar k;
  generate
    for (k = 0; k < 8; k = k + 1) begin : g_round
      wire signed [TONE_W+1:0] part = {
        {2{matrix_reg[k*TONE_W+TONE_W-1]}}, matrix_reg[k*TONE_W+:TONE_W]
      };
      wire signed [TONE_W+1:0] half = (shift == 5'd0) ? {(TONE_W + 2) {1'b0}} : ({{(TONE_W + 1) {1'b0}}, 1'b1} << (shift - 5'd1));
      wire signed [TONE_W+1:0] bias = half - {{(TONE_W + 1) {1'b0}}, part[TONE_W+1] & (shift != 5'd0)};
      wire signed [TONE_W+1:0] shifted = (part + bias) >>> shift;
      wire signed [G_W-1:0] limited = (shifted > 34'sd32767) ? 16'sh7FFF : (shifted < -34'sd32768) ? 16'sh8000 : shifted[G_W-1:0];

      always @(posedge clk) begin
        if (tick) rounded_reg[k*G_W+:G_W] <= limited;
      end
    end
  endgenerate

  // v + 2: squares
  reg [8*SQ_W-1:0] square_reg;

  generate
    for (k = 0; k < 8; k = k + 1) begin : g_square
      wire signed [ G_W-1:0] value = rounded_reg[k*G_W+:G_W];
      wire signed [SQ_W-1:0] square = value * value;

      always @(posedge clk) begin
        if (tick) square_reg[k*SQ_W+:SQ_W] <= square;
      end
    end
  endgenerate

  // v + 3 to v + 5: sum of the squares
  reg [4*(SQ_W+1)-1:0] sum4_reg;
  reg [2*(SQ_W+2)-1:0] sum2_reg;
  reg [ BLOCK_E_W-1:0] block_energy_reg;

  generate
    for (k = 0; k < 4; k = k + 1) begin : g_sum4
      always @(posedge clk) begin
        if (tick)
          sum4_reg[k*(SQ_W+1)+:SQ_W+1] <= {1'b0, square_reg[(2*k)*SQ_W+:SQ_W]} + {1'b0, square_reg[(2*k+1)*SQ_W+:SQ_W]};
      end
    end
    for (k = 0; k < 2; k = k + 1) begin : g_sum2
      always @(posedge clk) begin
        if (tick)
          sum2_reg[k*(SQ_W+2)+:SQ_W+2] <= {1'b0, sum4_reg[(2*k)*(SQ_W+1)+:SQ_W+1]} + {1'b0, sum4_reg[(2*k+1)*(SQ_W+1)+:SQ_W+1]};
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (tick) block_energy_reg <= sum2_reg[0+:SQ_W+2] + sum2_reg[SQ_W+2+:SQ_W+2];
  end

  // v + 6 to v + 8: candidate energy, comparison and next request
  wire [ENERGY_W-1:0] block_energy_wide = {{(ENERGY_W - BLOCK_E_W) {1'b0}}, block_energy_reg};
  wire [7:0] count_next = count_reg + 8'd1;
  wire better = ~best_valid_reg | (energy_reg > best_energy_reg);
  wire [CDV_W-1:0] best_value_next = better ? saturate_cd(candidate_reg) : best_value_reg;
  wire last_candidate = index_reg == (fine_reg ? {fine_half_reg[6:0], 1'b0} : {coarse_half_reg[6:0], 1'b0});
  wire signed [CAND_W-1:0] best_next_wide = {
    {(CAND_W - CDV_W) {best_value_next[CDV_W-1]}}, best_value_next
  };
  wire signed [CAND_W-1:0] center_wide = {{(CAND_W - CDV_W) {center_reg[CDV_W-1]}}, center_reg};
  wire signed [CAND_W-1:0] coarse_first = center_wide - $signed({3'b000, coarse_span_reg});
  wire signed [CAND_W-1:0] fine_first = best_next_wide - $signed({3'b000, fine_span_reg});
  wire signed [CAND_W-1:0] step_wide = $signed({11'd0, fine_reg ? fine_step_reg : coarse_step_reg});

  // peak of the fine cost, least-squares parabola over seven candidates
  wire [ENERGY_W-1:0] window_energy[0:6];
  reg signed [ENERGY_W+1:0] outer_diff_reg;
  reg signed [ENERGY_W+1:0] middle_diff_reg;
  reg signed [ENERGY_W+1:0] inner_diff_reg;
  reg [ENERGY_W:0] outer_sum_reg;
  reg [ENERGY_W:0] inner_sum_reg;
  reg [ENERGY_W-1:0] centre_reg;
  reg signed [FIT_W-1:0] slope_outer_reg;
  reg signed [FIT_W-1:0] slope_inner_reg;
  reg signed [FIT_W-1:0] curve_outer_reg;
  reg signed [FIT_W-1:0] curve_inner_reg;
  reg signed [FIT_W-1:0] slope_reg;
  reg signed [FIT_W-1:0] curve_reg;
  reg slope_negative_reg;
  reg concave_reg;
  reg [FIT_W-1:0] slope_magnitude_reg;
  reg [FIT_W-1:0] curve_magnitude_reg;
  reg [FIT_W-1:0] numerator_reg;
  reg [FIT_W-1:0] denominator_reg;

  genvar m;
  generate
    for (m = 0; m < 7; m = m + 1) begin : g_window
      assign window_energy[m] = window_reg[m*ENERGY_W+:ENERGY_W];
    end
  endgenerate

  wire signed [ENERGY_W+1:0] energy_plus3 = {2'b00, window_energy[0]};
  wire signed [ENERGY_W+1:0] energy_plus2 = {2'b00, window_energy[1]};
  wire signed [ENERGY_W+1:0] energy_plus1 = {2'b00, window_energy[2]};
  wire signed [ENERGY_W+1:0] energy_minus1 = {2'b00, window_energy[4]};
  wire signed [ENERGY_W+1:0] energy_minus2 = {2'b00, window_energy[5]};
  wire signed [ENERGY_W+1:0] energy_minus3 = {2'b00, window_energy[6]};

  function signed [FIT_W-1:0] widen;
    input signed [ENERGY_W+1:0] value;
    begin
      widen = {{(FIT_W - ENERGY_W - 2) {value[ENERGY_W+1]}}, value};
    end
  endfunction

  // slope 3a + 2b + c and curvature 5d - 3e - 4f of the window
  always @(posedge clk) begin
    if (tick) begin
      outer_diff_reg <= energy_plus3 - energy_minus3;
      middle_diff_reg <= energy_plus2 - energy_minus2;
      inner_diff_reg <= energy_plus1 - energy_minus1;
      outer_sum_reg <= {1'b0, window_energy[0]} + {1'b0, window_energy[6]};
      inner_sum_reg <= {1'b0, window_energy[2]} + {1'b0, window_energy[4]};
      centre_reg <= window_energy[3];

      slope_outer_reg <= (widen(outer_diff_reg) <<< 1) + widen(outer_diff_reg);
      slope_inner_reg <= (widen(middle_diff_reg) <<< 1) + widen(inner_diff_reg);
      curve_outer_reg <= ({{(FIT_W - ENERGY_W - 1) {1'b0}}, outer_sum_reg} << 2) + {{(FIT_W - ENERGY_W - 1) {1'b0}}, outer_sum_reg};
      curve_inner_reg <= ({{(FIT_W - ENERGY_W - 1) {1'b0}}, inner_sum_reg} << 1) + {{(FIT_W - ENERGY_W - 1) {1'b0}}, inner_sum_reg}
          + ({{(FIT_W - ENERGY_W) {1'b0}}, centre_reg} << 2);

      slope_reg <= slope_outer_reg + slope_inner_reg;
      curve_reg <= curve_outer_reg - curve_inner_reg;

      slope_negative_reg <= slope_reg[FIT_W-1];
      concave_reg <= curve_reg[FIT_W-1];
      slope_magnitude_reg <= slope_reg[FIT_W-1] ? -slope_reg : slope_reg;
      curve_magnitude_reg <= -curve_reg;

      numerator_reg <= (slope_magnitude_reg << 1) + slope_magnitude_reg;
      denominator_reg <= curve_magnitude_reg << 1;
    end
  end

  // vertex offset 3|D1|/(2|D2|) steps, one quotient bit per tick, at most one step
  reg [FIT_W-1:0] remainder_reg;
  reg [FRACTION_W:0] quotient_reg;
  reg dividing_reg;
  reg [16:0] offset_reg;

  wire [FIT_W:0] remainder_double = {remainder_reg, 1'b0};
  wire quotient_bit = remainder_double >= {1'b0, fit_denominator_reg};
  wire [FIT_W-1:0] remainder_less = remainder_double[FIT_W-1:0] - fit_denominator_reg;
  wire [FRACTION_W+16:0] quotient_product = quotient_reg * fine_step_reg;
  // fraction bits rounded away
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FRACTION_W+16:0] offset_rounded = quotient_product + {{(FRACTION_W + 9) {1'b0}}, 1'b1, {(FRACTION_W - 1) {1'b0}}};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CAND_W-1:0] offset_wide = {{(CAND_W - 17) {1'b0}}, offset_reg};
  wire signed [CAND_W-1:0] best_wide = {
    {(CAND_W - CDV_W) {best_value_reg[CDV_W-1]}}, best_value_reg
  };
  wire signed [CAND_W-1:0] offset_up = offset_wide;
  wire signed [CAND_W-1:0] offset_down = -offset_up;
  wire signed [CAND_W-1:0] offset_signed = fit_negative_reg ? offset_down : offset_up;
  wire signed [CAND_W-1:0] refined = best_wide + offset_signed;
  wire fit_window = fit_line_reg[5] & (window_index_reg == best_index_reg + 8'd3) & (window_index_reg >= 8'd6);
  wire finish = refine_step_reg == REFINE_LAST;

  always @(posedge clk) begin
    if (rst) dividing_reg <= 1'b0;
    else if (tick) begin
      if (refine_step_reg == REFINE_LOAD) begin
        remainder_reg <= fit_numerator_reg;
        dividing_reg <= fit_valid_reg & (fit_numerator_reg < fit_denominator_reg) & ~start & ~abort;
        quotient_reg  <= (fit_valid_reg & (fit_numerator_reg >= fit_denominator_reg)) ? {1'b1, {FRACTION_W{1'b0}}} : {(FRACTION_W + 1) {1'b0}};
      end else begin
        if (dividing_reg) begin
          remainder_reg <= quotient_bit ? remainder_less : remainder_double[FIT_W-1:0];
          quotient_reg  <= {quotient_reg[FRACTION_W-1:0], quotient_bit};
        end
        dividing_reg <= dividing_reg & (refine_step_reg > REFINE_LOAD) & (refine_step_reg < REFINE_LAST_BIT) & ~start & ~abort;
      end
    end
  end

  always @(posedge clk) begin
    if (tick) offset_reg <= offset_rounded[FRACTION_W+16:FRACTION_W];
  end

  always @(posedge clk) begin
    if (rst) begin
      busy_reg <= 1'b0;
      fine_reg <= 1'b0;
      done_reg <= 1'b0;
      aborted_reg <= 1'b0;
      waiting_reg <= 1'b0;
      measuring_reg <= 1'b0;
      start_line_reg <= 2'b00;
      index_reg <= 8'd0;
      requested_index_reg <= 8'd0;
      best_value_reg <= {CDV_W{1'b0}};
      best_energy_reg <= {ENERGY_W{1'b0}};
      best_valid_reg <= 1'b0;
      scored_reg <= 1'b0;
      request_reg <= 1'b0;
      req_valid_reg <= 1'b0;
      done_pulse_reg <= 1'b0;
      best_index_reg <= 8'd0;
      fit_line_reg <= 6'd0;
      fit_valid_reg <= 1'b0;
      refine_step_reg <= 5'd0;
    end else if (tick) begin
      req_valid_reg  <= 1'b0;
      done_pulse_reg <= 1'b0;
      start_line_reg <= {start_line_reg[0], start};

      if (start) begin
        busy_reg <= 1'b1;
        fine_reg <= 1'b0;
        done_reg <= 1'b0;
        aborted_reg <= 1'b0;
        waiting_reg <= 1'b0;
        measuring_reg <= 1'b0;
        index_reg <= 8'd0;
        requested_index_reg <= 8'd0;
        best_valid_reg <= 1'b0;
        scored_reg <= 1'b0;
        request_reg <= 1'b0;
        fit_line_reg <= 6'd0;
        fit_valid_reg <= 1'b0;
        refine_step_reg <= 5'd0;
      end else if (abort) begin
        busy_reg <= 1'b0;
        aborted_reg <= 1'b1;
        waiting_reg <= 1'b0;
        measuring_reg <= 1'b0;
        start_line_reg <= 2'b00;
        scored_reg <= 1'b0;
        request_reg <= 1'b0;
        fit_line_reg <= 6'd0;
        refine_step_reg <= 5'd0;
      end else begin
        // first candidate, two ticks after the start
        if (start_line_reg[1]) begin
          candidate_reg <= coarse_first;
          req_valid_reg <= 1'b1;
          req_value_reg <= saturate_cd(coarse_first);
          waiting_reg   <= 1'b1;
        end

        if (ack) begin
          waiting_reg <= 1'b0;
          measuring_reg <= 1'b1;
          threshold_reg <= s_ack_block + {{(BLOCK_W - 6) {1'b0}}, flush_reg};
          count_reg <= 8'd0;
          energy_reg <= {ENERGY_W{1'b0}};
        end

        if (counts_line[5] & measuring_reg) begin
          energy_reg <= energy_reg + block_energy_wide;
          count_reg  <= count_next;
          if (count_next == limit) begin
            measuring_reg <= 1'b0;
            scored_reg <= 1'b1;
          end
        end

        request_reg  <= 1'b0;
        fit_line_reg <= {fit_line_reg[4:0], scored_reg & fine_reg};
        if (scored_reg) begin
          scored_reg <= 1'b0;
          if (better) begin
            best_energy_reg <= energy_reg;
            best_index_reg  <= index_reg;
          end
          best_value_reg <= best_value_next;
          best_valid_reg <= 1'b1;
          if (fine_reg) begin
            window_reg <= {window_reg[6*ENERGY_W-1:0], energy_reg};
            window_index_reg <= index_reg;
            if (better) fit_valid_reg <= 1'b0;
          end
          if (!last_candidate) begin
            candidate_reg <= candidate_reg + step_wide;
            index_reg <= index_reg + 8'd1;
            request_reg <= 1'b1;
          end else if (!fine_reg) begin
            candidate_reg <= fine_first;
            index_reg <= 8'd0;
            fine_reg <= 1'b1;
            best_valid_reg <= 1'b0;
            fit_valid_reg <= 1'b0;
            request_reg <= 1'b1;
          end else begin
            refine_step_reg <= 5'd1;
          end
        end

        if (fit_window) begin
          fit_valid_reg <= concave_reg;
          fit_negative_reg <= slope_negative_reg;
          fit_numerator_reg <= numerator_reg;
          fit_denominator_reg <= denominator_reg;
        end

        if (refine_step_reg != 5'd0) refine_step_reg <= finish ? 5'd0 : refine_step_reg + 5'd1;

        if (request_reg) begin
          req_valid_reg <= 1'b1;
          req_value_reg <= saturate_cd(candidate_reg);
          requested_index_reg <= index_reg;
          waiting_reg <= 1'b1;
        end

        if (finish) begin
          busy_reg <= 1'b0;
          done_reg <= 1'b1;
          done_pulse_reg <= 1'b1;
          best_value_reg <= saturate_cd(refined);
        end
      end
    end
  end

  // events are single cycles, qualified by the tick
  always @(posedge clk) begin
    if (rst) done_event_reg <= 1'b0;
    else done_event_reg <= tick & finish & ~start & ~abort;
  end

  assign m_req_valid = req_valid_reg;
  assign m_req_value = req_value_reg;
  assign m_busy = busy_reg;
  assign m_done = done_pulse_reg;
  assign m_result = best_value_reg;
  assign evt_cdest_done = done_event_reg;
  assign stat_cdest = {
    best_energy_reg[ENERGY_W-1:9],
    {(32 - CDV_W) {1'b0}},
    best_value_reg,
    16'd0,
    requested_index_reg,
    4'd0,
    fine_reg,
    aborted_reg,
    done_reg,
    busy_reg
  };

endmodule
