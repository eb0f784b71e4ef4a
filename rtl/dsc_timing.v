`include "dsc_defs.vh"
`include "dsc_acq.vh"
`include "dsc_regs.vh"

module dsc_timing (
    input                        clk,
    input                        rst,
    input                        tick,
    input                        s_tone_valid,
    input  [   `DSC_EPOCH_W-1:0] s_tone_epoch,
    input  [`DSC_TONE_MAT_W-1:0] s_tone_wide,
    input                        s_hold,
    input                        s_enable,
    input  [               31:0] cfg_timing_ctrl,
    input  [               31:0] cfg_timing_lock,
    output                       m_clk_step_valid,
    output                       m_clk_step_dir,
    output                       m_lock,
    output [           32*3-1:0] stat_timing,
    output                       evt_timing_lock
);

  localparam EPOCH_W = `DSC_EPOCH_W;
  localparam TONE_W = `DSC_TONE_W;
  localparam M_W = 16;
  localparam PROD_W = 2 * M_W;
  localparam DET_W = PROD_W + 2;
  localparam THETA_W = 16;
  localparam LOOP_W = 32;
  localparam [LOOP_W-1:0] STEP = 32'd1 << 26;
  localparam [LOOP_W-1:0] MAX_POS = 32'h7FFF_FFFF;
  localparam [LOOP_W-1:0] MAX_NEG = 32'h8000_0000;

  // delay from the matrix register to the angle register
  localparam ANGLE_DELAY = 16;

  wire take = tick & s_tone_valid;

  // fields
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] ctrl_word = cfg_timing_ctrl;
  wire [31:0] lock_word = cfg_timing_lock;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [EPOCH_W-1:0] field_epoch_reg;
  reg field_enable_reg;
  reg [3:0] field_kp_reg;
  reg [3:0] field_ki_reg;
  reg [3:0] field_kf_reg;
  reg [15:0] field_threshold_reg;
  reg [7:0] field_count_reg;

  wire load = take & (s_tone_epoch != field_epoch_reg);

  always @(posedge clk) begin
    if (rst) field_epoch_reg <= {EPOCH_W{1'b0}};
    else if (load) field_epoch_reg <= s_tone_epoch;
  end

  always @(posedge clk) begin
    if (rst | load) begin
      field_enable_reg <= ctrl_word[`DSC_TIMING_CTRL_ENABLE];
      field_kp_reg <= ctrl_word[`DSC_TIMING_CTRL_KP];
      field_ki_reg <= ctrl_word[`DSC_TIMING_CTRL_KI];
      field_kf_reg <= ctrl_word[`DSC_TIMING_CTRL_KF];
      field_threshold_reg <= lock_word[`DSC_TIMING_LOCK_THRESHOLD];
      field_count_reg <= lock_word[`DSC_TIMING_LOCK_COUNT];
    end
  end

  wire use_enable = load ? ctrl_word[`DSC_TIMING_CTRL_ENABLE] : field_enable_reg;
  wire [3:0] use_kp = load ? ctrl_word[`DSC_TIMING_CTRL_KP] : field_kp_reg;
  wire [3:0] use_ki = load ? ctrl_word[`DSC_TIMING_CTRL_KI] : field_ki_reg;
  wire [3:0] use_kf = load ? ctrl_word[`DSC_TIMING_CTRL_KF] : field_kf_reg;
  wire [15:0] use_threshold = load ? lock_word[`DSC_TIMING_LOCK_THRESHOLD] : field_threshold_reg;
  wire [7:0] use_count_field = load ? lock_word[`DSC_TIMING_LOCK_COUNT] : field_count_reg;
  wire [7:0] use_count = (use_count_field == 8'd0) ? 8'd1 : use_count_field;
  wire held = s_hold | ~(use_enable | s_enable);

  // matrix register and block scaling
  reg [`DSC_TONE_MAT_W-1:0] matrix_reg;
  reg [ANGLE_DELAY:0] valid_line;

  always @(posedge clk) begin
    if (take) matrix_reg <= s_tone_wide;
  end

  always @(posedge clk) begin
    if (rst) valid_line <= {(ANGLE_DELAY + 1) {1'b0}};
    else if (tick) valid_line <= {valid_line[ANGLE_DELAY-1:0], s_tone_valid};
  end

  function [TONE_W-1:0] ones_magnitude;
    input [TONE_W-1:0] value;
    begin
      ones_magnitude = value ^ {TONE_W{value[TONE_W-1]}};
    end
  endfunction

  function [4:0] scale_of;
    input [TONE_W-1:0] value;
    integer b;
    /* verilator lint_off UNUSEDSIGNAL */
    integer amount;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      amount = 0;
      for (b = M_W - 1; b < TONE_W; b = b + 1) if (value[b]) amount = b - (M_W - 2);
      scale_of = amount[4:0];
    end
  endfunction

  wire [TONE_W-1:0] magnitude_or = ones_magnitude(
      matrix_reg[0*TONE_W+:TONE_W]
  ) | ones_magnitude(
      matrix_reg[1*TONE_W+:TONE_W]
  ) | ones_magnitude(
      matrix_reg[2*TONE_W+:TONE_W]
  ) | ones_magnitude(
      matrix_reg[3*TONE_W+:TONE_W]
  ) | ones_magnitude(
      matrix_reg[4*TONE_W+:TONE_W]
  ) | ones_magnitude(
      matrix_reg[5*TONE_W+:TONE_W]
  ) | ones_magnitude(
      matrix_reg[6*TONE_W+:TONE_W]
  ) | ones_magnitude(
      matrix_reg[7*TONE_W+:TONE_W]
  );

  reg [4:0] scale_reg;
  reg [`DSC_TONE_MAT_W-1:0] matrix_b_reg;

  always @(posedge clk) begin
    if (tick) begin
      scale_reg <= scale_of(magnitude_or);
      matrix_b_reg <= matrix_reg;
    end
  end

  reg [8*M_W-1:0] scaled_reg;

  genvar k;
  generate
    for (k = 0; k < 8; k = k + 1) begin : g_scale
      wire signed [TONE_W-1:0] part = matrix_b_reg[k*TONE_W+:TONE_W];

      // the block scaling leaves the bits above M_W equal to the sign
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [TONE_W-1:0] shifted = part >>> scale_reg;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        if (tick) scaled_reg[k*M_W+:M_W] <= shifted[M_W-1:0];
      end
    end
  endgenerate

  // determinant
  wire signed [M_W-1:0] xx_re = scaled_reg[0*M_W+:M_W];
  wire signed [M_W-1:0] xx_im = scaled_reg[1*M_W+:M_W];
  wire signed [M_W-1:0] xy_re = scaled_reg[2*M_W+:M_W];
  wire signed [M_W-1:0] xy_im = scaled_reg[3*M_W+:M_W];
  wire signed [M_W-1:0] yx_re = scaled_reg[4*M_W+:M_W];
  wire signed [M_W-1:0] yx_im = scaled_reg[5*M_W+:M_W];
  wire signed [M_W-1:0] yy_re = scaled_reg[6*M_W+:M_W];
  wire signed [M_W-1:0] yy_im = scaled_reg[7*M_W+:M_W];

  reg signed [PROD_W-1:0] diag_rr_reg;
  reg signed [PROD_W-1:0] diag_ii_reg;
  reg signed [PROD_W-1:0] diag_ri_reg;
  reg signed [PROD_W-1:0] diag_ir_reg;
  reg signed [PROD_W-1:0] cross_rr_reg;
  reg signed [PROD_W-1:0] cross_ii_reg;
  reg signed [PROD_W-1:0] cross_ri_reg;
  reg signed [PROD_W-1:0] cross_ir_reg;

  always @(posedge clk) begin
    if (tick) begin
      diag_rr_reg  <= xx_re * yy_re;
      diag_ii_reg  <= xx_im * yy_im;
      diag_ri_reg  <= xx_re * yy_im;
      diag_ir_reg  <= xx_im * yy_re;
      cross_rr_reg <= xy_re * yx_re;
      cross_ii_reg <= xy_im * yx_im;
      cross_ri_reg <= xy_re * yx_im;
      cross_ir_reg <= xy_im * yx_re;
    end
  end

  reg signed [DET_W-1:0] diag_re_reg;
  reg signed [DET_W-1:0] diag_im_reg;
  reg signed [DET_W-1:0] cross_re_reg;
  reg signed [DET_W-1:0] cross_im_reg;
  reg signed [DET_W-1:0] det_re_reg;
  reg signed [DET_W-1:0] det_im_reg;

  function signed [DET_W-1:0] widen;
    input [PROD_W-1:0] value;
    begin
      widen = {{(DET_W - PROD_W) {value[PROD_W-1]}}, value};
    end
  endfunction

  always @(posedge clk) begin
    if (tick) begin
      diag_re_reg  <= widen(diag_rr_reg) - widen(diag_ii_reg);
      diag_im_reg  <= widen(diag_ri_reg) + widen(diag_ir_reg);
      cross_re_reg <= widen(cross_rr_reg) - widen(cross_ii_reg);
      cross_im_reg <= widen(cross_ri_reg) + widen(cross_ir_reg);
      det_re_reg   <= diag_re_reg - cross_re_reg;
      det_im_reg   <= diag_im_reg - cross_im_reg;
    end
  end

  // argument of the determinant, 2^16 per turn
  wire [THETA_W-1:0] angle;

  dsc_cpr_atan #(
      .IN_W(DET_W),
      .W   (16),
      .ITER(16),
      .Z   (20)
  ) u_atan (
      .clk    (clk),
      .tick   (tick),
      .s_re   (det_re_reg),
      .s_im   (det_im_reg),
      .m_angle(angle)
  );

  wire signed [THETA_W-1:0] theta = angle;
  wire angle_valid = valid_line[ANGLE_DELAY];
  wire [THETA_W:0] theta_magnitude = theta[THETA_W-1] ? -{1'b1, theta} : {1'b0, theta};
  wire theta_good = theta_magnitude <= {1'b0, use_threshold};

  // loop filter
  function [LOOP_W-1:0] saturate;
    input [LOOP_W+1:0] value;
    begin
      if (!value[LOOP_W+1] & (value[LOOP_W] | value[LOOP_W-1])) saturate = MAX_POS;
      else if (value[LOOP_W+1] & ~(value[LOOP_W] & value[LOOP_W-1])) saturate = MAX_NEG;
      else saturate = value[LOOP_W-1:0];
    end
  endfunction

  function [LOOP_W+1:0] extend;
    input [LOOP_W-1:0] value;
    begin
      extend = {{2{value[LOOP_W-1]}}, value};
    end
  endfunction

  wire signed [LOOP_W+1:0] theta_wide = {{(LOOP_W + 2 - THETA_W) {theta[THETA_W-1]}}, theta};
  wire [LOOP_W+1:0] integral_term = theta_wide <<< (5'd16 - {1'b0, use_ki});

  // phase change since the previous block, modulo one turn
  reg [THETA_W-1:0] previous_theta_reg;
  reg previous_valid_reg;

  wire [THETA_W-1:0] theta_change = previous_valid_reg ? theta - previous_theta_reg : {THETA_W{1'b0}};
  wire signed [LOOP_W+1:0] change_wide = {
    {(LOOP_W + 2 - THETA_W) {theta_change[THETA_W-1]}}, theta_change
  };
  wire [LOOP_W+1:0] frequency_term = change_wide <<< (5'd16 - {1'b0, use_kf});

  always @(posedge clk) begin
    if (rst) previous_valid_reg <= 1'b0;
    else if (tick & angle_valid) previous_valid_reg <= 1'b1;
  end

  always @(posedge clk) begin
    if (tick & angle_valid) previous_theta_reg <= theta;
  end
  // theta times 2^16 fits in 32 bits, so the top two bits only repeat the sign
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LOOP_W+1:0] proportional_term = theta_wide <<< (5'd16 - {1'b0, use_kp});
  /* verilator lint_on UNUSEDSIGNAL */

  reg [LOOP_W-1:0] integrator_reg;
  reg [LOOP_W-1:0] proportional_reg;
  reg [LOOP_W-1:0] correction_reg;
  reg [LOOP_W-1:0] accumulator_reg;
  reg sum_valid_reg;
  reg correction_valid_reg;

  always @(posedge clk) begin
    if (rst) begin
      integrator_reg <= {LOOP_W{1'b0}};
      sum_valid_reg <= 1'b0;
      correction_valid_reg <= 1'b0;
    end else if (tick) begin
      sum_valid_reg <= angle_valid;
      correction_valid_reg <= sum_valid_reg;
      if (angle_valid & ~held)
        integrator_reg <= saturate(extend(integrator_reg) + integral_term + frequency_term);
    end
  end

  always @(posedge clk) begin
    if (tick) begin
      if (angle_valid) proportional_reg <= proportional_term[LOOP_W-1:0];
      if (sum_valid_reg)
        correction_reg <= saturate(extend(proportional_reg) + extend(integrator_reg));
    end
  end

  // step decision, at most one per tick
  wire [LOOP_W-1:0] added = correction_valid_reg ? correction_reg : {LOOP_W{1'b0}};
  wire [LOOP_W-1:0] sum = saturate(extend(accumulator_reg) + extend(added));
  wire signed [LOOP_W-1:0] sum_signed = sum;
  wire advance = sum_signed >= $signed(STEP);
  wire delay = sum_signed <= -$signed(STEP);
  wire step = tick & ~held & (advance | delay);

  reg step_valid_reg;
  reg step_dir_reg;
  reg [15:0] advance_count_reg;
  reg [15:0] delay_count_reg;

  always @(posedge clk) begin
    if (rst) begin
      accumulator_reg <= {LOOP_W{1'b0}};
      advance_count_reg <= 16'd0;
      delay_count_reg <= 16'd0;
      step_dir_reg <= 1'b0;
    end else if (tick & ~held) begin
      if (advance) begin
        accumulator_reg <= sum - STEP;
        advance_count_reg <= advance_count_reg + 1'b1;
        step_dir_reg <= 1'b1;
      end else if (delay) begin
        accumulator_reg <= sum + STEP;
        delay_count_reg <= delay_count_reg + 1'b1;
        step_dir_reg <= 1'b0;
      end else begin
        accumulator_reg <= sum;
      end
    end
  end

  // the synthesizer takes a step in the cycle after the tick, so the valid is
  // cleared in every other cycle, gaps included
  always @(posedge clk) begin
    if (rst) step_valid_reg <= 1'b0;
    else step_valid_reg <= step;
  end

  assign m_clk_step_valid = step_valid_reg;
  assign m_clk_step_dir   = step_dir_reg;

  // lock detector
  reg [7:0] good_count_reg;
  reg [7:0] bad_count_reg;
  reg lock_reg;
  reg hold_status_reg;
  reg [THETA_W-1:0] theta_status_reg;
  reg lock_event_reg;

  wire [7:0] good_next = (good_count_reg == 8'hFF) ? 8'hFF : good_count_reg + 8'd1;
  wire [7:0] bad_next = (bad_count_reg == 8'hFF) ? 8'hFF : bad_count_reg + 8'd1;
  wire lock_rise = tick & ~held & angle_valid & theta_good & ~lock_reg & (good_next >= use_count);

  always @(posedge clk) begin
    if (rst) begin
      good_count_reg <= 8'd0;
      bad_count_reg <= 8'd0;
      lock_reg <= 1'b0;
      hold_status_reg <= 1'b0;
      theta_status_reg <= {THETA_W{1'b0}};
    end else if (tick) begin
      hold_status_reg <= held;
      if (angle_valid) theta_status_reg <= theta;
      if (held) begin
        good_count_reg <= 8'd0;
        bad_count_reg <= 8'd0;
        lock_reg <= 1'b0;
      end else if (angle_valid) begin
        if (theta_good) begin
          good_count_reg <= good_next;
          bad_count_reg  <= 8'd0;
          if (good_next >= use_count) lock_reg <= 1'b1;
        end else begin
          bad_count_reg  <= bad_next;
          good_count_reg <= 8'd0;
          if (bad_next >= use_count) lock_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) lock_event_reg <= 1'b0;
    else lock_event_reg <= lock_rise;
  end

  assign m_lock = lock_reg;
  assign evt_timing_lock = lock_event_reg;
  assign stat_timing = {
    delay_count_reg,
    advance_count_reg,
    integrator_reg,
    theta_status_reg,
    14'd0,
    hold_status_reg,
    lock_reg
  };

endmodule
