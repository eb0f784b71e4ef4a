`include "dsc_defs.vh"
`include "dsc_regs.vh"

module dsc_frontend #(
    parameter P = 160
) (
    input                      clk,
    input                      rst,
    input                      tick,
    input                      s_adc_valid,
    input                      s_adc_first,
    input  [              1:0] s_adc_epoch,
    input  [        4*P*8-1:0] s_adc_data,
    // reserved bits of the register words are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  [             31:0] cfg_fe_ctrl,
    input  [             31:0] cfg_fe_skew,
    input  [             31:0] cfg_fe_iq_xa,
    input  [             31:0] cfg_fe_iq_xb,
    input  [             31:0] cfg_fe_iq_xc,
    input  [             31:0] cfg_fe_iq_ya,
    input  [             31:0] cfg_fe_iq_yb,
    input  [             31:0] cfg_fe_iq_yc,
    input  [             31:0] cfg_fe_agc_target,
    input  [             31:0] cfg_fe_gain_x,
    input  [             31:0] cfg_fe_gain_y,
    input  [             31:0] cfg_fe_stat_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    output                     m_fe_valid,
    output                     m_fe_first,
    output [              1:0] m_fe_epoch,
    output [2*P*`DSC_FE_W-1:0] m_fe_x,
    output [2*P*`DSC_FE_W-1:0] m_fe_y,
    output [         32*9-1:0] stat_fe,
    output                     evt_stat_done
);

  `include "dsc_skew_table.vh"

  localparam ADC_W = `DSC_ADC_W;
  localparam EPOCH_W = `DSC_EPOCH_W;
  localparam LANE_BITS = P * ADC_W;
  localparam Y_W = 11;
  localparam Z_W = 10;
  localparam IQ_W = 11;
  localparam TAPS_W = `DSC_SKEW_TAPS * `DSC_SKEW_COEF_W;

  // stage numbers, stage k holds a word k - 1 ticks after it entered
  localparam ST_DC = 1;
  localparam ST_SKEW = 3;
  localparam ST_DC_MEAN = 6;
  localparam ST_DC_UPDATE = 7;
  localparam ST_IQ = 7;
  localparam ST_GAIN = 9;
  localparam ST_OUT = 10;
  localparam ST_AGC_ERROR = 17;
  localparam ST_AGC_LOOP = 18;
  localparam ST_WINDOW = 17;
  localparam DEPTH = ST_AGC_LOOP - 1;

  // unity iq coefficients
  localparam [15:0] IQ_ONE = 16'h4000;

  genvar l;

  // sideband pipeline, index k is the word entering stage k + 1, up to the last
  // stage that loads fields
  reg  [              DEPTH:1] valid_reg;
  reg  [              DEPTH:1] first_reg;
  reg  [    DEPTH*EPOCH_W-1:0] epoch_reg;
  wire [              DEPTH:0] sb_valid = {valid_reg, s_adc_valid};
  wire [              DEPTH:0] sb_first = {first_reg, s_adc_first};
  wire [(DEPTH+1)*EPOCH_W-1:0] sb_epoch = {epoch_reg, s_adc_epoch};

  always @(posedge clk) begin
    if (rst) valid_reg <= {DEPTH{1'b0}};
    else if (tick) valid_reg <= sb_valid[DEPTH-1:0];
  end

  always @(posedge clk) begin
    if (rst) begin
      first_reg <= {DEPTH{1'b0}};
      epoch_reg <= {DEPTH * EPOCH_W{1'b0}};
    end else if (tick) begin
      first_reg <= sb_first[DEPTH-1:0];
      epoch_reg <= sb_epoch[DEPTH*EPOCH_W-1:0];
    end
  end

  assign m_fe_valid = sb_valid[ST_OUT];
  assign m_fe_first = sb_first[ST_OUT];
  assign m_fe_epoch = sb_epoch[ST_OUT*EPOCH_W+:EPOCH_W];

  // committed fields
  wire cfg_dc_en = cfg_fe_ctrl[`DSC_FE_CTRL_DC_EN];
  wire cfg_skew_en = cfg_fe_ctrl[`DSC_FE_CTRL_SKEW_EN];
  wire cfg_iq_en = cfg_fe_ctrl[`DSC_FE_CTRL_IQ_EN];
  wire cfg_agc_en = cfg_fe_ctrl[`DSC_FE_CTRL_AGC_EN];
  wire [3:0] cfg_dc_shift = cfg_fe_ctrl[`DSC_FE_CTRL_DC_SHIFT];
  wire [3:0] cfg_agc_shift = cfg_fe_ctrl[`DSC_FE_CTRL_AGC_SHIFT];
  wire [95:0] cfg_iq = cfg_iq_en ?
      {cfg_fe_iq_yc[15:0], cfg_fe_iq_yb[15:0], cfg_fe_iq_ya[15:0],
       cfg_fe_iq_xc[15:0], cfg_fe_iq_xb[15:0], cfg_fe_iq_xa[15:0]} :
      {16'h0000, IQ_ONE, IQ_ONE, 16'h0000, IQ_ONE, IQ_ONE};

  // fields in use per stage
  wire dc_en;
  wire [3:0] dc_shift_mean;
  wire [3:0] dc_shift_update;
  wire [95:0] iq_coef;
  wire [32:0] gain_field;
  wire [35:0] agc_error_field;
  wire [32:0] agc_loop_field;
  wire [4:0] window;
  wire window_restart;

  // only the window stage uses the load strobe
  /* verilator lint_off PINCONNECTEMPTY */
  dsc_fe_field #(
      .W(1)
  ) u_field_dc (
      .clk    (clk),
      .rst    (rst),
      .tick   (tick),
      .s_valid(sb_valid[ST_DC-1]),
      .s_first(sb_first[ST_DC-1]),
      .s_epoch(sb_epoch[(ST_DC-1)*EPOCH_W+:EPOCH_W]),
      .cfg    (cfg_dc_en),
      .load   (),
      .field  (dc_en)
  );

  dsc_fe_field #(
      .W(4)
  ) u_field_dc_mean (
      .clk    (clk),
      .rst    (rst),
      .tick   (tick),
      .s_valid(sb_valid[ST_DC_MEAN-1]),
      .s_first(sb_first[ST_DC_MEAN-1]),
      .s_epoch(sb_epoch[(ST_DC_MEAN-1)*EPOCH_W+:EPOCH_W]),
      .cfg    (cfg_dc_shift),
      .load   (),
      .field  (dc_shift_mean)
  );

  dsc_fe_field #(
      .W(4)
  ) u_field_dc_update (
      .clk    (clk),
      .rst    (rst),
      .tick   (tick),
      .s_valid(sb_valid[ST_DC_UPDATE-1]),
      .s_first(sb_first[ST_DC_UPDATE-1]),
      .s_epoch(sb_epoch[(ST_DC_UPDATE-1)*EPOCH_W+:EPOCH_W]),
      .cfg    (cfg_dc_shift),
      .load   (),
      .field  (dc_shift_update)
  );

  dsc_fe_field #(
      .W(96)
  ) u_field_iq (
      .clk    (clk),
      .rst    (rst),
      .tick   (tick),
      .s_valid(sb_valid[ST_IQ-1]),
      .s_first(sb_first[ST_IQ-1]),
      .s_epoch(sb_epoch[(ST_IQ-1)*EPOCH_W+:EPOCH_W]),
      .cfg    (cfg_iq),
      .load   (),
      .field  (iq_coef)
  );

  dsc_fe_field #(
      .W(33)
  ) u_field_gain (
      .clk    (clk),
      .rst    (rst),
      .tick   (tick),
      .s_valid(sb_valid[ST_GAIN-1]),
      .s_first(sb_first[ST_GAIN-1]),
      .s_epoch(sb_epoch[(ST_GAIN-1)*EPOCH_W+:EPOCH_W]),
      .cfg    ({cfg_agc_en, cfg_fe_gain_y[15:0], cfg_fe_gain_x[15:0]}),
      .load   (),
      .field  (gain_field)
  );

  dsc_fe_field #(
      .W(36)
  ) u_field_agc_error (
      .clk    (clk),
      .rst    (rst),
      .tick   (tick),
      .s_valid(sb_valid[ST_AGC_ERROR-1]),
      .s_first(sb_first[ST_AGC_ERROR-1]),
      .s_epoch(sb_epoch[(ST_AGC_ERROR-1)*EPOCH_W+:EPOCH_W]),
      .cfg    ({cfg_agc_shift, cfg_fe_agc_target}),
      .load   (),
      .field  (agc_error_field)
  );

  dsc_fe_field #(
      .W(33)
  ) u_field_agc_loop (
      .clk    (clk),
      .rst    (rst),
      .tick   (tick),
      .s_valid(sb_valid[ST_AGC_LOOP-1]),
      .s_first(sb_first[ST_AGC_LOOP-1]),
      .s_epoch(sb_epoch[(ST_AGC_LOOP-1)*EPOCH_W+:EPOCH_W]),
      .cfg    ({cfg_agc_en, cfg_fe_gain_y[15:0], cfg_fe_gain_x[15:0]}),
      .load   (),
      .field  (agc_loop_field)
  );

  dsc_fe_field #(
      .W(5)
  ) u_field_window (
      .clk    (clk),
      .rst    (rst),
      .tick   (tick),
      .s_valid(sb_valid[ST_WINDOW-1]),
      .s_first(sb_first[ST_WINDOW-1]),
      .s_epoch(sb_epoch[(ST_WINDOW-1)*EPOCH_W+:EPOCH_W]),
      .cfg    (cfg_fe_stat_ctrl[4:0]),
      .load   (window_restart),
      .field  (window)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // lanes: dc removal and skew
  wire [4*P*Y_W-1:0] lane_y;
  wire [4*P*Z_W-1:0] lane_z;

  generate
    for (l = 0; l < 4; l = l + 1) begin : g_lane
      wire [5:0] code = cfg_skew_en ? cfg_fe_skew[8*l+:6] : 6'd0;
      wire [TAPS_W-1:0] taps;

      // table lookup ahead of the load, so the multipliers only see a 2:1 mux
      reg [TAPS_W-1:0] taps_committed_reg;

      // Follow the committed code in every cycle, not only on ticks. A reset of
      // one cycle loads the field from this register, and the register file
      // resets the committed set only a cycle earlier, with no tick between.
      always @(posedge clk) begin
        taps_committed_reg <= dsc_skew_taps(code);
      end

      /* verilator lint_off PINCONNECTEMPTY */
      dsc_fe_field #(
          .W(TAPS_W)
      ) u_field_skew (
          .clk    (clk),
          .rst    (rst),
          .tick   (tick),
          .s_valid(sb_valid[ST_SKEW-1]),
          .s_first(sb_first[ST_SKEW-1]),
          .s_epoch(sb_epoch[(ST_SKEW-1)*EPOCH_W+:EPOCH_W]),
          .cfg    (taps_committed_reg),
          .load   (),
          .field  (taps)
      );
      /* verilator lint_on PINCONNECTEMPTY */

      dsc_fe_dc #(
          .P(P)
      ) u_dc (
          .clk         (clk),
          .rst         (rst),
          .tick        (tick),
          .s_data      (s_adc_data[l*LANE_BITS+:LANE_BITS]),
          .dc_en       (dc_en),
          .shift_mean  (dc_shift_mean),
          .shift_update(dc_shift_update),
          .update_valid(sb_valid[ST_DC_UPDATE-1]),
          .m_y         (lane_y[l*P*Y_W+:P*Y_W])
      );

      dsc_fe_skew #(
          .P(P)
      ) u_skew (
          .clk       (clk),
          .rst       (rst),
          .tick      (tick),
          .s_y       (lane_y[l*P*Y_W+:P*Y_W]),
          .s_valid   (sb_valid[ST_DC]),
          .hold_valid(sb_valid[ST_SKEW-1]),
          .taps      (taps),
          .m_z       (lane_z[l*P*Z_W+:P*Z_W])
      );
    end
  endgenerate

  // polarizations: iq correction, gain, agc and statistics
  wire [P*IQ_W-1:0] iq_i_x;
  wire [P*IQ_W-1:0] iq_q_x;
  wire [P*IQ_W-1:0] iq_i_y;
  wire [P*IQ_W-1:0] iq_q_y;
  wire [      15:0] loop_gain_x;
  wire [      15:0] loop_gain_y;
  wire [      15:0] power_x;
  wire [      15:0] power_y;
  wire              gain_agc_en = gain_field[32];
  wire [      15:0] gain_x = gain_agc_en ? loop_gain_x : gain_field[15:0];
  wire [      15:0] gain_y = gain_agc_en ? loop_gain_y : gain_field[31:16];
  wire [      25:0] stat_x_ii;
  wire [      25:0] stat_x_qq;
  wire [      25:0] stat_x_iq;
  wire [      25:0] stat_y_ii;
  wire [      25:0] stat_y_qq;
  wire [      25:0] stat_y_iq;

  dsc_fe_iq #(
      .P(P)
  ) u_iq_x (
      .clk   (clk),
      .tick  (tick),
      .s_i   (lane_z[0*P*Z_W+:P*Z_W]),
      .s_q   (lane_z[1*P*Z_W+:P*Z_W]),
      .coef_a(iq_coef[0+:16]),
      .coef_b(iq_coef[16+:16]),
      .coef_c(iq_coef[32+:16]),
      .m_i   (iq_i_x),
      .m_q   (iq_q_x)
  );

  dsc_fe_iq #(
      .P(P)
  ) u_iq_y (
      .clk   (clk),
      .tick  (tick),
      .s_i   (lane_z[2*P*Z_W+:P*Z_W]),
      .s_q   (lane_z[3*P*Z_W+:P*Z_W]),
      .coef_a(iq_coef[48+:16]),
      .coef_b(iq_coef[64+:16]),
      .coef_c(iq_coef[80+:16]),
      .m_i   (iq_i_y),
      .m_q   (iq_q_y)
  );

  dsc_fe_gain #(
      .P(P)
  ) u_gain_x (
      .clk   (clk),
      .tick  (tick),
      .s_i   (iq_i_x),
      .s_q   (iq_q_x),
      .gain  (gain_x),
      .m_data(m_fe_x)
  );

  dsc_fe_gain #(
      .P(P)
  ) u_gain_y (
      .clk   (clk),
      .tick  (tick),
      .s_i   (iq_i_y),
      .s_q   (iq_q_y),
      .gain  (gain_y),
      .m_data(m_fe_y)
  );

  dsc_fe_agc #(
      .P(P)
  ) u_agc_x (
      .clk         (clk),
      .rst         (rst),
      .tick        (tick),
      .s_data      (m_fe_x),
      .target      (agc_error_field[15:0]),
      .shift       (agc_error_field[35:32]),
      .agc_en      (agc_loop_field[32]),
      .manual      (agc_loop_field[15:0]),
      .cfg_manual  (cfg_fe_gain_x[15:0]),
      .update_valid(sb_valid[ST_AGC_LOOP-1]),
      .m_power     (power_x),
      .m_gain      (loop_gain_x)
  );

  dsc_fe_agc #(
      .P(P)
  ) u_agc_y (
      .clk         (clk),
      .rst         (rst),
      .tick        (tick),
      .s_data      (m_fe_y),
      .target      (agc_error_field[31:16]),
      .shift       (agc_error_field[35:32]),
      .agc_en      (agc_loop_field[32]),
      .manual      (agc_loop_field[31:16]),
      .cfg_manual  (cfg_fe_gain_y[15:0]),
      .update_valid(sb_valid[ST_AGC_LOOP-1]),
      .m_power     (power_y),
      .m_gain      (loop_gain_y)
  );

  dsc_fe_stat #(
      .P(P)
  ) u_stat_x (
      .clk (clk),
      .tick(tick),
      .s_i (lane_z[0*P*Z_W+:P*Z_W]),
      .s_q (lane_z[1*P*Z_W+:P*Z_W]),
      .m_ii(stat_x_ii),
      .m_qq(stat_x_qq),
      .m_iq(stat_x_iq)
  );

  dsc_fe_stat #(
      .P(P)
  ) u_stat_y (
      .clk (clk),
      .tick(tick),
      .s_i (lane_z[2*P*Z_W+:P*Z_W]),
      .s_q (lane_z[3*P*Z_W+:P*Z_W]),
      .m_ii(stat_y_ii),
      .m_qq(stat_y_qq),
      .m_iq(stat_y_iq)
  );

  // statistics window
  wire [32*8-1:0] window_stat;

  dsc_fe_window u_window (
      .clk      (clk),
      .rst      (rst),
      .tick     (tick),
      .s_valid  (sb_valid[ST_WINDOW-1]),
      .restart  (window_restart),
      .window   (window),
      .s_x_ii   (stat_x_ii),
      .s_x_qq   (stat_x_qq),
      .s_x_iq   (stat_x_iq),
      .s_y_ii   (stat_y_ii),
      .s_y_qq   (stat_y_qq),
      .s_y_iq   (stat_y_iq),
      .s_power_x(power_x),
      .s_power_y(power_y),
      .m_stat   (window_stat),
      .m_done   (evt_stat_done)
  );

  // gain in use
  reg [31:0] gain_status_reg;

  always @(posedge clk) begin
    if (rst) gain_status_reg <= 32'h1000_1000;
    else if (tick && sb_valid[ST_GAIN-1]) gain_status_reg <= {gain_y, gain_x};
  end

  assign stat_fe = {gain_status_reg, window_stat};

endmodule
