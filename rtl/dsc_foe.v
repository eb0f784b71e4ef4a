`include "dsc_defs.vh"

module dsc_foe #(
    parameter P = 160
) (
    input                    clk,
    input                    rst,
    input                    tick,
    input                    s_eq_valid,
    input                    s_eq_first,
    input  [            1:0] s_eq_epoch,
    input  [P*`DSC_EQ_W-1:0] s_eq_x,
    input  [P*`DSC_EQ_W-1:0] s_eq_y,
    input  [           31:0] cfg_foe_ctrl,
    input  [           31:0] cfg_foe_nco,
    output                   m_foe_valid,
    output                   m_foe_first,
    output [            1:0] m_foe_epoch,
    output [P*`DSC_EQ_W-1:0] m_foe_x,
    output [P*`DSC_EQ_W-1:0] m_foe_y,
    output [           19:0] m_foe_nco,
    output [           19:0] m_foe_freq,
    output [       32*2-1:0] stat_foe
);

  localparam SYMS = P / 2;
  localparam EW = `DSC_EQ_W;
  localparam E = P >= 80 ? 8 : 2;
  localparam LATENCY = 7;
  localparam MAX_AVG = 12;
  localparam [31:0] SYMS_WORD = SYMS;
  localparam [19:0] STEP = SYMS_WORD[19:0];

  // fields; the other bits of the words are reserved
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    31:0] ctrl_word = cfg_foe_ctrl;
  wire [    31:0] nco_word = cfg_foe_nco;
  /* verilator lint_on UNUSEDSIGNAL */
  wire            cfg_track = ctrl_word[0];
  wire            cfg_preload = ctrl_word[1];
  wire [     3:0] cfg_avg = ctrl_word[11:8] > MAX_AVG ? MAX_AVG : ctrl_word[11:8];
  wire [     3:0] cfg_smooth = ctrl_word[15:12];
  wire [    19:0] cfg_freq = nco_word[19:0];

  reg  [     1:0] epoch_reg;
  reg             track_reg;
  reg  [     3:0] avg_reg;
  reg  [     3:0] smooth_reg;

  wire            load = s_eq_valid && s_eq_first && s_eq_epoch != epoch_reg;
  wire [     3:0] avg_word = load ? cfg_avg : avg_reg;
  wire            track_word = load ? cfg_track : track_reg;

  // nco and window count
  reg  [    19:0] nco_reg;
  reg  [    19:0] freq_reg;
  reg  [    11:0] count_reg;
  reg             hist_valid_reg;
  reg  [2*EW-1:0] last_x_reg;
  reg  [2*EW-1:0] last_y_reg;

  wire [    19:0] freq_word = load && cfg_preload ? cfg_freq : freq_reg;
  wire [    11:0] count_word = load ? 12'd0 : count_reg;
  wire [    11:0] count_mask = (12'd1 << avg_word) - 12'd1;
  wire            window_first = count_word == 12'd0;
  wire            window_last = count_word == count_mask;

  wire            est_valid;
  wire            est_tracked;
  wire [    19:0] est_value;
  reg  [    19:0] estimate_reg;
  reg             estimate_seen_reg;
  reg             estimate_tracked_reg;

  // tracking step, 2^-smooth of the distance to the estimate, rounded half up
  wire [    20:0] track_error = {estimate_reg[19], estimate_reg} - {freq_reg[19], freq_reg};
  wire [    20:0] track_round = smooth_reg == 4'd0 ? 21'd0 : 21'd1 << (smooth_reg - 4'd1);
  wire [    20:0] track_sum = track_error + track_round;
  // the new frequency lies between the old one and the estimate, so the sum
  // wraps correctly at 20 bits and the sign of the step is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    20:0] track_step = $signed(track_sum) >>> smooth_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [    19:0] freq_tracked = freq_reg + track_step[19:0];

  always @(posedge clk) begin
    if (rst) begin
      epoch_reg <= 2'd0;
      track_reg <= cfg_track;
      avg_reg <= cfg_avg;
      smooth_reg <= cfg_smooth;
      nco_reg <= 20'd0;
      freq_reg <= cfg_freq;
      count_reg <= 12'd0;
      hist_valid_reg <= 1'b0;
      estimate_reg <= 20'd0;
      estimate_seen_reg <= 1'b0;
      estimate_tracked_reg <= 1'b0;
    end else if (tick) begin
      if (load) begin
        epoch_reg <= s_eq_epoch;
        track_reg  <= cfg_track;
        avg_reg    <= cfg_avg;
        smooth_reg <= cfg_smooth;
      end

      if (load && cfg_preload) freq_reg <= cfg_freq;
      else if (estimate_tracked_reg && track_reg) freq_reg <= freq_tracked;

      if (s_eq_valid) begin
        nco_reg <= nco_reg + STEP * freq_word;
        count_reg <= (count_word + 12'd1) & count_mask;
        hist_valid_reg <= 1'b1;
      end

      estimate_tracked_reg <= est_tracked;
      if (est_valid) begin
        estimate_reg <= est_value;
        estimate_seen_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (tick && s_eq_valid) begin
      last_x_reg <= s_eq_x[P*EW-1-:2*EW];
      last_y_reg <= s_eq_y[P*EW-1-:2*EW];
    end
  end

  // input stage
  reg            in_valid_reg;
  reg            in_first_reg;
  reg [     1:0] in_epoch_reg;
  reg            in_window_first_reg;
  reg            in_window_last_reg;
  reg            in_window_track_reg;
  reg [P*EW-1:0] in_x_reg;
  reg [P*EW-1:0] in_y_reg;
  reg [2*EW-1:0] in_prev_x_reg;
  reg [2*EW-1:0] in_prev_y_reg;
  reg [    19:0] in_nco_reg;
  reg [    19:0] in_freq_reg;

  always @(posedge clk) begin
    if (rst) in_valid_reg <= 1'b0;
    else if (tick) in_valid_reg <= s_eq_valid;
  end

  always @(posedge clk) begin
    if (rst) begin
      in_first_reg <= 1'b0;
      in_epoch_reg <= 2'd0;
      in_nco_reg   <= 20'd0;
      in_freq_reg  <= 20'd0;
    end else if (tick) begin
      in_first_reg <= s_eq_first;
      in_epoch_reg <= s_eq_epoch;
      in_nco_reg   <= nco_reg;
      in_freq_reg  <= freq_word;
    end
  end

  always @(posedge clk) begin
    if (tick) begin
      in_window_first_reg <= window_first;
      in_window_last_reg <= window_last;
      in_window_track_reg <= track_word;
      in_x_reg <= s_eq_x;
      in_y_reg <= s_eq_y;
      in_prev_x_reg <= hist_valid_reg ? last_x_reg : {2 * EW{1'b0}};
      in_prev_y_reg <= hist_valid_reg ? last_y_reg : {2 * EW{1'b0}};
    end
  end

  // estimator
  dsc_foe_est #(
      .SYMS(SYMS),
      .E   (E)
  ) u_est (
      .clk           (clk),
      .rst           (rst),
      .tick          (tick),
      .s_valid       (in_valid_reg),
      .s_window_first(in_window_first_reg),
      .s_window_last (in_window_last_reg),
      .s_window_track(in_window_track_reg),
      .s_x           (in_x_reg),
      .s_y           (in_y_reg),
      .s_prev_x      (in_prev_x_reg),
      .s_prev_y      (in_prev_y_reg),
      .m_valid       (est_valid),
      .m_tracked     (est_tracked),
      .m_estimate    (est_value)
  );

  // angles
  wire [SYMS*10-1:0] angle;

  dsc_foe_angle #(
      .SYMS(SYMS)
  ) u_angle (
      .clk    (clk),
      .tick   (tick),
      .s_nco  (in_nco_reg),
      .s_freq (in_freq_reg),
      .m_angle(angle)
  );

  // symbols wait for the table stage
  reg [P*EW-1:0] x_d2_reg;
  reg [P*EW-1:0] y_d2_reg;
  reg [P*EW-1:0] x_d3_reg;
  reg [P*EW-1:0] y_d3_reg;
  reg [P*EW-1:0] x_d4_reg;
  reg [P*EW-1:0] y_d4_reg;
  reg [SYMS*10-1:0] cos_reg;
  reg [SYMS*10-1:0] sin_reg;

  wire [SYMS*10-1:0] cos_value;
  wire [SYMS*10-1:0] sin_value;

  always @(posedge clk) begin
    if (tick) begin
      x_d2_reg <= in_x_reg;
      y_d2_reg <= in_y_reg;
      x_d3_reg <= x_d2_reg;
      y_d3_reg <= y_d2_reg;
      x_d4_reg <= x_d3_reg;
      y_d4_reg <= y_d3_reg;
      cos_reg  <= cos_value;
      sin_reg  <= sin_value;
    end
  end

  genvar k;
  generate
    for (k = 0; k < SYMS; k = k + 1) begin : g_pos
      dsc_foe_sin u_sin (
          .s_angle(angle[k*10+:10]),
          .m_cos  (cos_value[k*10+:10]),
          .m_sin  (sin_value[k*10+:10])
      );

      dsc_foe_rotate u_rot_x (
          .clk  (clk),
          .tick (tick),
          .s_re (x_d4_reg[2*k*EW+:EW]),
          .s_im (x_d4_reg[(2*k+1)*EW+:EW]),
          .s_cos(cos_reg[k*10+:10]),
          .s_sin(sin_reg[k*10+:10]),
          .m_re (m_foe_x[2*k*EW+:EW]),
          .m_im (m_foe_x[(2*k+1)*EW+:EW])
      );

      dsc_foe_rotate u_rot_y (
          .clk  (clk),
          .tick (tick),
          .s_re (y_d4_reg[2*k*EW+:EW]),
          .s_im (y_d4_reg[(2*k+1)*EW+:EW]),
          .s_cos(cos_reg[k*10+:10]),
          .s_sin(sin_reg[k*10+:10]),
          .m_re (m_foe_y[2*k*EW+:EW]),
          .m_im (m_foe_y[(2*k+1)*EW+:EW])
      );
    end
  endgenerate

  // sideband and nco state follow the word
  reg [LATENCY-1:1] valid_reg;
  reg [LATENCY-1:1] first_reg;
  reg [1:0] epoch_d_reg[1:LATENCY-1];
  reg [19:0] nco_d_reg[1:LATENCY-1];
  reg [19:0] freq_d_reg[1:LATENCY-1];
  integer s;

  always @(posedge clk) begin
    if (rst) valid_reg <= {(LATENCY - 1) {1'b0}};
    else if (tick) valid_reg <= {valid_reg[LATENCY-2:1], in_valid_reg};
  end

  always @(posedge clk) begin
    if (rst) begin
      first_reg <= {(LATENCY - 1) {1'b0}};
      for (s = 1; s < LATENCY; s = s + 1) begin
        epoch_d_reg[s] <= 2'd0;
        nco_d_reg[s]   <= 20'd0;
        freq_d_reg[s]  <= 20'd0;
      end
    end else if (tick) begin
      first_reg <= {first_reg[LATENCY-2:1], in_first_reg};
      epoch_d_reg[1] <= in_epoch_reg;
      nco_d_reg[1] <= in_nco_reg;
      freq_d_reg[1] <= in_freq_reg;
      for (s = 2; s < LATENCY; s = s + 1) begin
        epoch_d_reg[s] <= epoch_d_reg[s-1];
        nco_d_reg[s]   <= nco_d_reg[s-1];
        freq_d_reg[s]  <= freq_d_reg[s-1];
      end
    end
  end

  assign m_foe_valid = valid_reg[LATENCY-1];
  assign m_foe_first = first_reg[LATENCY-1];
  assign m_foe_epoch = epoch_d_reg[LATENCY-1];
  assign m_foe_nco = nco_d_reg[LATENCY-1];
  assign m_foe_freq = freq_d_reg[LATENCY-1];

  assign stat_foe = {12'd0, freq_reg, estimate_seen_reg, 11'd0, estimate_reg};

endmodule
