`include "dsc_defs.vh"

module dsc_cpr #(
    parameter P = 160
) (
    input                      clk,
    input                      rst,
    input                      tick,
    input                      s_foe_valid,
    input                      s_foe_first,
    input  [              1:0] s_foe_epoch,
    input  [  P*`DSC_EQ_W-1:0] s_foe_x,
    input  [  P*`DSC_EQ_W-1:0] s_foe_y,
    input  [             19:0] s_foe_nco,
    input  [             19:0] s_foe_freq,
    input  [             31:0] cfg_cpr_ctrl,
    input  [             31:0] cfg_demap_ctrl,
    input  [             31:0] cfg_demap_level,
    output                     m_cpr_valid,
    output                     m_cpr_first,
    output [              1:0] m_cpr_epoch,
    output [  P*`DSC_EQ_W-1:0] m_cpr_x,
    output [  P*`DSC_EQ_W-1:0] m_cpr_y,
    output                     m_ph_valid,
    output [P/2*`DSC_PH_W-1:0] m_ph_x,
    output [P/2*`DSC_PH_W-1:0] m_ph_y,
    output [         32*2-1:0] stat_cpr,
    output                     evt_cpr_slip
);

  localparam SYMS = P / 2;
  localparam NG = SYMS / 4;
  localparam EW = `DSC_EQ_W;
  localparam AHEAD = (14 + NG - 1) / NG;
  localparam BPS_AHEAD = (4 + NG - 1) / NG;
  localparam LATENCY = 28 + 2 * AHEAD;

  // slots of the word along the pipeline, counted from the input register
  localparam VV_SLOT = 18 + AHEAD;
  localparam FINE_SLOT = 9 + BPS_AHEAD;
  localparam BPS_SLOT = 19 + 2 * BPS_AHEAD;
  localparam THETA_SLOT = 19 + 2 * AHEAD;
  localparam NCO_SLOT = THETA_SLOT + 4;
  localparam PHASE_SLOT = THETA_SLOT + 5;
  localparam TABLE_SLOT = THETA_SLOT + 6;

  // fields; the other bits of the words are reserved
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] ctrl_word = cfg_cpr_ctrl;
  wire [31:0] format_word = cfg_demap_ctrl;
  wire [31:0] level_word = cfg_demap_level;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [1:0] epoch_reg;
  reg [3:0] shift_reg;
  reg [3:0] gain_shift_reg;
  reg [1:0] window_reg;
  reg format_reg;
  reg [8:0] level_reg;

  wire load = s_foe_valid && s_foe_first && s_foe_epoch != epoch_reg;

  always @(posedge clk) begin
    if (rst) begin
      epoch_reg      <= 2'd0;
      shift_reg      <= ctrl_word[3:0];
      gain_shift_reg <= ctrl_word[7:4];
      window_reg     <= ctrl_word[9:8];
      format_reg     <= format_word[0];
      level_reg      <= level_word[8:0];
    end else if (tick && load) begin
      epoch_reg      <= s_foe_epoch;
      shift_reg      <= ctrl_word[3:0];
      gain_shift_reg <= ctrl_word[7:4];
      window_reg     <= ctrl_word[9:8];
      format_reg     <= format_word[0];
      level_reg      <= level_word[8:0];
    end
  end

  wire [8:0] level_in = load ? level_word[8:0] : level_reg;
  wire [3:0] gain_shift_in = load ? ctrl_word[7:4] : gain_shift_reg;
  wire format_in = load ? format_word[0] : format_reg;

  // sideband and fields follow the word
  reg [LATENCY:1] valid_reg;
  reg [LATENCY:1] first_reg;
  reg [1:0] epoch_d_reg[1:LATENCY];
  reg [3:0] shift_d_reg[1:PHASE_SLOT];
  reg [THETA_SLOT:1] format_d_reg;
  reg [8:0] level_d_reg[1:FINE_SLOT];
  reg [1:0] window_d_reg;
  reg [19:0] nco_d_reg[1:NCO_SLOT];
  reg [19:0] freq_d_reg[1:NCO_SLOT];
  integer s;

  always @(posedge clk) begin
    if (rst) valid_reg <= {LATENCY{1'b0}};
    else if (tick) valid_reg <= {valid_reg[LATENCY-1:1], s_foe_valid};
  end

  always @(posedge clk) begin
    if (tick) begin
      first_reg <= {first_reg[LATENCY-1:1], s_foe_first};
      epoch_d_reg[1] <= s_foe_epoch;
      shift_d_reg[1] <= load ? ctrl_word[3:0] : shift_reg;
      format_d_reg <= {format_d_reg[THETA_SLOT-1:1], format_in};
      level_d_reg[1] <= level_in;
      window_d_reg <= load ? ctrl_word[9:8] : window_reg;
      for (s = 2; s <= FINE_SLOT; s = s + 1) level_d_reg[s] <= level_d_reg[s-1];
      nco_d_reg[1]  <= s_foe_nco;
      freq_d_reg[1] <= s_foe_freq;
      for (s = 2; s <= LATENCY; s = s + 1) epoch_d_reg[s] <= epoch_d_reg[s-1];
      for (s = 2; s <= PHASE_SLOT; s = s + 1) shift_d_reg[s] <= shift_d_reg[s-1];
      for (s = 2; s <= NCO_SLOT; s = s + 1) begin
        nco_d_reg[s]  <= nco_d_reg[s-1];
        freq_d_reg[s] <= freq_d_reg[s-1];
      end
    end
  end

  // 16qam gain at the input
  wire [P*EW-1:0] gain_x;
  wire [P*EW-1:0] gain_y;

  dsc_cpr_gain #(
      .SYMS(SYMS)
  ) u_gain_x (
      .clk     (clk),
      .rst     (rst),
      .tick    (tick),
      .s_valid (s_foe_valid),
      .s_active(format_in),
      .s_level (level_in),
      .s_shift (gain_shift_in),
      .s_z     (s_foe_x),
      .m_z     (gain_x)
  );

  dsc_cpr_gain #(
      .SYMS(SYMS)
  ) u_gain_y (
      .clk     (clk),
      .rst     (rst),
      .tick    (tick),
      .s_valid (s_foe_valid),
      .s_active(format_in),
      .s_level (level_in),
      .s_shift (gain_shift_in),
      .s_z     (s_foe_y),
      .m_z     (gain_y)
  );

  // symbols wait for their estimates
  reg [P*EW-1:0] x_d_reg[1:TABLE_SLOT];
  reg [P*EW-1:0] y_d_reg[1:TABLE_SLOT];

  always @(posedge clk) begin
    if (tick) begin
      x_d_reg[1] <= gain_x;
      y_d_reg[1] <= gain_y;
      for (s = 2; s <= TABLE_SLOT; s = s + 1) begin
        x_d_reg[s] <= x_d_reg[s-1];
        y_d_reg[s] <= y_d_reg[s-1];
      end
    end
  end

  // viterbi-viterbi estimates, delayed to the slot
  wire [NG*10-1:0] vv_x;
  wire [NG*10-1:0] vv_y;
  reg  [NG*10-1:0] vv_x_d_reg[VV_SLOT+1:THETA_SLOT];
  reg  [NG*10-1:0] vv_y_d_reg[VV_SLOT+1:THETA_SLOT];

  dsc_cpr_vv #(
      .SYMS(SYMS)
  ) u_vv_x (
      .clk     (clk),
      .rst     (rst),
      .tick    (tick),
      .s_valid (valid_reg[1]),
      .s_z     (x_d_reg[1]),
      .s_window(window_d_reg),
      .m_theta (vv_x)
  );

  dsc_cpr_vv #(
      .SYMS(SYMS)
  ) u_vv_y (
      .clk     (clk),
      .rst     (rst),
      .tick    (tick),
      .s_valid (valid_reg[1]),
      .s_z     (y_d_reg[1]),
      .s_window(window_d_reg),
      .m_theta (vv_y)
  );

  always @(posedge clk) begin
    if (tick) begin
      vv_x_d_reg[VV_SLOT+1] <= vv_x;
      vv_y_d_reg[VV_SLOT+1] <= vv_y;
      for (s = VV_SLOT + 2; s <= THETA_SLOT; s = s + 1) begin
        vv_x_d_reg[s] <= vv_x_d_reg[s-1];
        vv_y_d_reg[s] <= vv_y_d_reg[s-1];
      end
    end
  end

  // blind phase search estimates, delayed to the slot where the
  // viterbi-viterbi window reaches further ahead
  wire [NG*10-1:0] bps_x;
  wire [NG*10-1:0] bps_y;
  wire [NG*10-1:0] bps_slot_x;
  wire [NG*10-1:0] bps_slot_y;

  dsc_cpr_bps #(
      .SYMS(SYMS)
  ) u_bps_x (
      .clk         (clk),
      .rst         (rst),
      .tick        (tick),
      .s_valid     (valid_reg[1]),
      .s_z         (x_d_reg[1]),
      .s_level     (level_d_reg[1]),
      .s_fine_valid(valid_reg[FINE_SLOT]),
      .s_fine_z    (x_d_reg[FINE_SLOT]),
      .s_fine_level(level_d_reg[FINE_SLOT]),
      .m_theta     (bps_x)
  );

  dsc_cpr_bps #(
      .SYMS(SYMS)
  ) u_bps_y (
      .clk         (clk),
      .rst         (rst),
      .tick        (tick),
      .s_valid     (valid_reg[1]),
      .s_z         (y_d_reg[1]),
      .s_level     (level_d_reg[1]),
      .s_fine_valid(valid_reg[FINE_SLOT]),
      .s_fine_z    (y_d_reg[FINE_SLOT]),
      .s_fine_level(level_d_reg[FINE_SLOT]),
      .m_theta     (bps_y)
  );

  generate
    if (THETA_SLOT > BPS_SLOT) begin : g_bps_delay
      reg [NG*10-1:0] bps_x_d_reg[BPS_SLOT+1:THETA_SLOT];
      reg [NG*10-1:0] bps_y_d_reg[BPS_SLOT+1:THETA_SLOT];

      always @(posedge clk) begin
        if (tick) begin
          bps_x_d_reg[BPS_SLOT+1] <= bps_x;
          bps_y_d_reg[BPS_SLOT+1] <= bps_y;
          for (s = BPS_SLOT + 2; s <= THETA_SLOT; s = s + 1) begin
            bps_x_d_reg[s] <= bps_x_d_reg[s-1];
            bps_y_d_reg[s] <= bps_y_d_reg[s-1];
          end
        end
      end

      assign bps_slot_x = bps_x_d_reg[THETA_SLOT];
      assign bps_slot_y = bps_y_d_reg[THETA_SLOT];
    end else begin : g_bps_direct
      assign bps_slot_x = bps_x;
      assign bps_slot_y = bps_y;
    end
  endgenerate

  // estimator slot, selected by the format of the word
  wire [NG*10-1:0] theta_x = format_d_reg[THETA_SLOT] ? bps_slot_x : vv_x_d_reg[THETA_SLOT];
  wire [NG*10-1:0] theta_y = format_d_reg[THETA_SLOT] ? bps_slot_y : vv_y_d_reg[THETA_SLOT];

  // unwrapping
  wire [NG*14-1:0] phase_x;
  wire [NG*14-1:0] phase_y;

  dsc_cpr_unwrap #(
      .NG(NG)
  ) u_unwrap_x (
      .clk    (clk),
      .rst    (rst),
      .tick   (tick),
      .s_valid(valid_reg[THETA_SLOT]),
      .s_theta(theta_x),
      .m_phase(phase_x)
  );

  dsc_cpr_unwrap #(
      .NG(NG)
  ) u_unwrap_y (
      .clk    (clk),
      .rst    (rst),
      .tick   (tick),
      .s_valid(valid_reg[THETA_SLOT]),
      .s_theta(theta_y),
      .m_phase(phase_y)
  );

  // slip detection
  wire        slip_x;
  wire        slip_y;
  wire [15:0] count_x;
  wire [15:0] count_y;
  wire [13:0] last_x;
  wire [13:0] last_y;
  reg         slip_event_reg;

  dsc_cpr_slip #(
      .NG(NG)
  ) u_slip_x (
      .clk         (clk),
      .rst         (rst),
      .tick        (tick),
      .s_valid     (valid_reg[PHASE_SLOT]),
      .s_shift     (shift_d_reg[PHASE_SLOT]),
      .s_phase     (phase_x),
      .s_next_valid(valid_reg[NCO_SLOT]),
      .s_next_freq (freq_d_reg[NCO_SLOT]),
      .m_slip      (slip_x),
      .m_count     (count_x),
      .m_phase     (last_x)
  );

  dsc_cpr_slip #(
      .NG(NG)
  ) u_slip_y (
      .clk         (clk),
      .rst         (rst),
      .tick        (tick),
      .s_valid     (valid_reg[PHASE_SLOT]),
      .s_shift     (shift_d_reg[PHASE_SLOT]),
      .s_phase     (phase_y),
      .s_next_valid(valid_reg[NCO_SLOT]),
      .s_next_freq (freq_d_reg[NCO_SLOT]),
      .m_slip      (slip_y),
      .m_count     (count_y),
      .m_phase     (last_y)
  );

  always @(posedge clk) begin
    if (rst) slip_event_reg <= 1'b0;
    else slip_event_reg <= slip_x || slip_y;
  end

  // nco angles of the word for the total phase
  wire [SYMS*10-1:0] nco_angle;

  dsc_foe_angle #(
      .SYMS(SYMS)
  ) u_angle (
      .clk    (clk),
      .tick   (tick),
      .s_nco  (nco_d_reg[NCO_SLOT]),
      .s_freq (freq_d_reg[NCO_SLOT]),
      .m_angle(nco_angle)
  );

  // rotation by the carrier estimate of each group
  genvar g;
  genvar k;
  generate
    for (g = 0; g < NG; g = g + 1) begin : g_group
      // the estimate is rounded to 1024 steps per turn
      /* verilator lint_off UNUSEDSIGNAL */
      wire [13:0] rounded_x = phase_x[g*14+:14] + 14'd2;
      wire [13:0] rounded_y = phase_y[g*14+:14] + 14'd2;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [ 9:0] cos_x;
      wire [ 9:0] sin_x;
      wire [ 9:0] cos_y;
      wire [ 9:0] sin_y;
      reg  [ 9:0] angle_x_reg;
      reg  [ 9:0] angle_y_reg;
      reg  [ 9:0] cos_x_reg;
      reg  [ 9:0] sin_x_reg;
      reg  [ 9:0] cos_y_reg;
      reg  [ 9:0] sin_y_reg;

      dsc_foe_sin u_sin_x (
          .s_angle(rounded_x[11:2]),
          .m_cos  (cos_x),
          .m_sin  (sin_x)
      );

      dsc_foe_sin u_sin_y (
          .s_angle(rounded_y[11:2]),
          .m_cos  (cos_y),
          .m_sin  (sin_y)
      );

      always @(posedge clk) begin
        if (tick) begin
          angle_x_reg <= rounded_x[11:2];
          angle_y_reg <= rounded_y[11:2];
          cos_x_reg   <= cos_x;
          sin_x_reg   <= sin_x;
          cos_y_reg   <= cos_y;
          sin_y_reg   <= sin_y;
        end
      end

      for (k = 4 * g; k < 4 * g + 4; k = k + 1) begin : g_pos
        reg [9:0] total_x_reg[0:2];
        reg [9:0] total_y_reg[0:2];

        // total phase removed, nco plus carrier
        always @(posedge clk) begin
          if (tick) begin
            total_x_reg[0] <= nco_angle[k*10+:10] + angle_x_reg;
            total_y_reg[0] <= nco_angle[k*10+:10] + angle_y_reg;
            total_x_reg[1] <= total_x_reg[0];
            total_y_reg[1] <= total_y_reg[0];
            total_x_reg[2] <= total_x_reg[1];
            total_y_reg[2] <= total_y_reg[1];
          end
        end

        assign m_ph_x[k*`DSC_PH_W+:`DSC_PH_W] = {total_x_reg[2], 2'b00};
        assign m_ph_y[k*`DSC_PH_W+:`DSC_PH_W] = {total_y_reg[2], 2'b00};

        dsc_foe_rotate u_rot_x (
            .clk  (clk),
            .tick (tick),
            .s_re (x_d_reg[TABLE_SLOT][2*k*EW+:EW]),
            .s_im (x_d_reg[TABLE_SLOT][(2*k+1)*EW+:EW]),
            .s_cos(cos_x_reg),
            .s_sin(sin_x_reg),
            .m_re (m_cpr_x[2*k*EW+:EW]),
            .m_im (m_cpr_x[(2*k+1)*EW+:EW])
        );

        dsc_foe_rotate u_rot_y (
            .clk  (clk),
            .tick (tick),
            .s_re (y_d_reg[TABLE_SLOT][2*k*EW+:EW]),
            .s_im (y_d_reg[TABLE_SLOT][(2*k+1)*EW+:EW]),
            .s_cos(cos_y_reg),
            .s_sin(sin_y_reg),
            .m_re (m_cpr_y[2*k*EW+:EW]),
            .m_im (m_cpr_y[(2*k+1)*EW+:EW])
        );
      end
    end
  endgenerate

  assign m_cpr_valid = valid_reg[LATENCY];
  assign m_cpr_first = first_reg[LATENCY];
  assign m_cpr_epoch = epoch_d_reg[LATENCY];
  assign m_ph_valid = valid_reg[LATENCY];
  assign stat_cpr = {2'b00, last_y, 2'b00, last_x, count_y, count_x};
  assign evt_cpr_slip = slip_event_reg;

endmodule
