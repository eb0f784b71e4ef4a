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
  localparam BPS_AHEAD = (`DSC_BPS_HALF + NG - 1) / NG;
  localparam LATENCY = 28 + 2 * AHEAD;
  // highest bit of the 10-bit total phase that the phase bus drops
  localparam PH_ROUND = 9 - `DSC_PH_W;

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
    if (rst) begin
      first_reg <= {LATENCY{1'b0}};
      for (s = 1; s <= LATENCY; s = s + 1) epoch_d_reg[s] <= 2'd0;
    end else if (tick) begin
      first_reg <= {first_reg[LATENCY-1:1], s_foe_first};
      epoch_d_reg[1] <= s_foe_epoch;
      for (s = 2; s <= LATENCY; s = s + 1) epoch_d_reg[s] <= epoch_d_reg[s-1];
    end
  end

  always @(posedge clk) begin
    if (tick) begin
      shift_d_reg[1] <= load ? ctrl_word[3:0] : shift_reg;
      format_d_reg   <= {format_d_reg[THETA_SLOT-1:1], format_in};
      level_d_reg[1] <= level_in;
      window_d_reg   <= load ? ctrl_word[9:8] : window_reg;
      for (s = 2; s <= FINE_SLOT; s = s + 1) level_d_reg[s] <= level_d_reg[s-1];
      nco_d_reg[1]  <= s_foe_nco;
      freq_d_reg[1] <= s_foe_freq;
      for (s = 2; s <= PHASE_SLOT; s = s + 1) shift_d_reg[s] <= shift_d_reg[s-1];
      for (s = 2; s <= NCO_SLOT; s = s + 1) begin
        nco_d_reg[s]  <= nco_d_reg[s-1];
        freq_d_reg[s] <= freq_d_reg[s-1];
      end
    end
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

  // both polarizations alike, x first
  wire [P*EW-1:0] foe_z[0:1];
  wire [P*EW-1:0] cpr_z[0:1];
  wire [P/2*`DSC_PH_W-1:0] ph[0:1];
  wire [1:0] slip;
  wire [15:0] count[0:1];
  wire [13:0] last[0:1];

  assign foe_z[0] = s_foe_x;
  assign foe_z[1] = s_foe_y;

  genvar pol;
  genvar g;
  genvar k;
  generate
    for (pol = 0; pol < 2; pol = pol + 1) begin : g_pol
      integer d;

      // 16qam gain at the input
      wire [P*EW-1:0] gain_z;

      dsc_cpr_gain #(
          .SYMS(SYMS)
      ) u_gain (
          .clk     (clk),
          .rst     (rst),
          .tick    (tick),
          .s_valid (s_foe_valid),
          .s_active(format_in),
          .s_level (level_in),
          .s_shift (gain_shift_in),
          .s_z     (foe_z[pol]),
          .m_z     (gain_z)
      );

      // symbols wait for their estimates
      reg [P*EW-1:0] z_d_reg[1:TABLE_SLOT];

      always @(posedge clk) begin
        if (tick) begin
          z_d_reg[1] <= gain_z;
          for (d = 2; d <= TABLE_SLOT; d = d + 1) z_d_reg[d] <= z_d_reg[d-1];
        end
      end

      // viterbi-viterbi estimates, delayed to the slot
      wire [NG*10-1:0] vv;
      reg  [NG*10-1:0] vv_d_reg[VV_SLOT+1:THETA_SLOT];

      dsc_cpr_vv #(
          .SYMS(SYMS)
      ) u_vv (
          .clk     (clk),
          .rst     (rst),
          .tick    (tick),
          .s_valid (valid_reg[1]),
          .s_z     (z_d_reg[1]),
          .s_window(window_d_reg),
          .m_theta (vv)
      );

      always @(posedge clk) begin
        if (tick) begin
          vv_d_reg[VV_SLOT+1] <= vv;
          for (d = VV_SLOT + 2; d <= THETA_SLOT; d = d + 1) vv_d_reg[d] <= vv_d_reg[d-1];
        end
      end

      // blind phase search estimates, delayed to the slot where the
      // viterbi-viterbi window reaches further ahead
      wire [NG*10-1:0] bps;
      wire [NG*10-1:0] bps_slot;

      dsc_cpr_bps #(
          .SYMS(SYMS)
      ) u_bps (
          .clk         (clk),
          .rst         (rst),
          .tick        (tick),
          .s_valid     (valid_reg[1]),
          .s_z         (z_d_reg[1]),
          .s_level     (level_d_reg[1]),
          .s_fine_valid(valid_reg[FINE_SLOT]),
          .s_fine_z    (z_d_reg[FINE_SLOT]),
          .s_fine_level(level_d_reg[FINE_SLOT]),
          .m_theta     (bps)
      );

      if (THETA_SLOT > BPS_SLOT) begin : g_bps_delay
        reg [NG*10-1:0] bps_d_reg[BPS_SLOT+1:THETA_SLOT];

        always @(posedge clk) begin
          if (tick) begin
            bps_d_reg[BPS_SLOT+1] <= bps;
            for (d = BPS_SLOT + 2; d <= THETA_SLOT; d = d + 1) bps_d_reg[d] <= bps_d_reg[d-1];
          end
        end

        assign bps_slot = bps_d_reg[THETA_SLOT];
      end else begin : g_bps_direct
        assign bps_slot = bps;
      end

      // estimator slot, selected by the format of the word
      wire [NG*10-1:0] theta = format_d_reg[THETA_SLOT] ? bps_slot : vv_d_reg[THETA_SLOT];

      // unwrapping
      wire [NG*14-1:0] phase;

      dsc_cpr_unwrap #(
          .NG(NG)
      ) u_unwrap (
          .clk    (clk),
          .rst    (rst),
          .tick   (tick),
          .s_valid(valid_reg[THETA_SLOT]),
          .s_theta(theta),
          .m_phase(phase)
      );

      // slip detection
      dsc_cpr_slip #(
          .NG(NG)
      ) u_slip (
          .clk         (clk),
          .rst         (rst),
          .tick        (tick),
          .s_valid     (valid_reg[PHASE_SLOT]),
          .s_shift     (shift_d_reg[PHASE_SLOT]),
          .s_phase     (phase),
          .s_next_valid(valid_reg[NCO_SLOT]),
          .s_next_freq (freq_d_reg[NCO_SLOT]),
          .m_slip      (slip[pol]),
          .m_count     (count[pol]),
          .m_phase     (last[pol])
      );

      // rotation by the carrier estimate of each group
      for (g = 0; g < NG; g = g + 1) begin : g_group
        // the estimate is rounded to 1024 steps per turn
        /* verilator lint_off UNUSEDSIGNAL */
        wire [13:0] rounded = phase[g*14+:14] + 14'd2;
        /* verilator lint_on UNUSEDSIGNAL */
        wire [ 9:0] cos;
        wire [ 9:0] sin;
        reg  [ 9:0] angle_reg;
        reg  [ 9:0] cos_reg;
        reg  [ 9:0] sin_reg;

        dsc_foe_sin u_sin (
            .s_angle(rounded[11:2]),
            .m_cos  (cos),
            .m_sin  (sin)
        );

        always @(posedge clk) begin
          if (tick) begin
            angle_reg <= rounded[11:2];
            cos_reg   <= cos;
            sin_reg   <= sin;
          end
        end

        for (k = 4 * g; k < 4 * g + 4; k = k + 1) begin : g_pos
          reg [          9:0] total_reg;
          reg [`DSC_PH_W-1:0] phase_reg [0:1];

          // total phase removed, nco plus carrier, rounded half up to the bus
          always @(posedge clk) begin
            if (tick) begin
              total_reg <= nco_angle[k*10+:10] + angle_reg;
              phase_reg[0] <= total_reg[9-:`DSC_PH_W] + {{(`DSC_PH_W - 1) {1'b0}}, total_reg[PH_ROUND]};
              phase_reg[1] <= phase_reg[0];
            end
          end

          assign ph[pol][k*`DSC_PH_W+:`DSC_PH_W] = phase_reg[1];

          dsc_foe_rotate u_rot (
              .clk  (clk),
              .tick (tick),
              .s_re (z_d_reg[TABLE_SLOT][2*k*EW+:EW]),
              .s_im (z_d_reg[TABLE_SLOT][(2*k+1)*EW+:EW]),
              .s_cos(cos_reg),
              .s_sin(sin_reg),
              .m_re (cpr_z[pol][2*k*EW+:EW]),
              .m_im (cpr_z[pol][(2*k+1)*EW+:EW])
          );
        end
      end
    end
  endgenerate

  reg slip_event_reg;

  always @(posedge clk) begin
    if (rst) slip_event_reg <= 1'b0;
    else slip_event_reg <= |slip;
  end

  assign m_cpr_valid = valid_reg[LATENCY];
  assign m_cpr_first = first_reg[LATENCY];
  assign m_cpr_epoch = epoch_d_reg[LATENCY];
  assign m_cpr_x = cpr_z[0];
  assign m_cpr_y = cpr_z[1];
  assign m_ph_valid = valid_reg[LATENCY];
  assign m_ph_x = ph[0];
  assign m_ph_y = ph[1];
  assign stat_cpr = {2'b00, last[1], 2'b00, last[0], count[1], count[0]};
  assign evt_cpr_slip = slip_event_reg;

endmodule
