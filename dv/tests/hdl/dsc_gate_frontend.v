`include "dsc_defs.vh"

// data outputs left open, so that a flat synthesis keeps only the control cone
module dsc_gate_frontend #(
    parameter P = 16
) (
    input              clk,
    input              rst,
    input              tick,
    input              s_adc_valid,
    input              s_adc_first,
    input  [      1:0] s_adc_epoch,
    input  [4*P*8-1:0] s_adc_data,
    input  [     31:0] cfg_fe_ctrl,
    input  [     31:0] cfg_fe_skew,
    input  [     31:0] cfg_fe_iq_xa,
    input  [     31:0] cfg_fe_iq_xb,
    input  [     31:0] cfg_fe_iq_xc,
    input  [     31:0] cfg_fe_iq_ya,
    input  [     31:0] cfg_fe_iq_yb,
    input  [     31:0] cfg_fe_iq_yc,
    input  [     31:0] cfg_fe_agc_target,
    input  [     31:0] cfg_fe_gain_x,
    input  [     31:0] cfg_fe_gain_y,
    input  [     31:0] cfg_fe_stat_ctrl,
    output             m_fe_valid,
    output             m_fe_first,
    output [      1:0] m_fe_epoch,
    output             evt_stat_done
);

  dsc_frontend #(
      .P(P)
  ) u_fe (
      .clk              (clk),
      .rst              (rst),
      .tick             (tick),
      .s_adc_valid      (s_adc_valid),
      .s_adc_first      (s_adc_first),
      .s_adc_epoch      (s_adc_epoch),
      .s_adc_data       (s_adc_data),
      .cfg_fe_ctrl      (cfg_fe_ctrl),
      .cfg_fe_skew      (cfg_fe_skew),
      .cfg_fe_iq_xa     (cfg_fe_iq_xa),
      .cfg_fe_iq_xb     (cfg_fe_iq_xb),
      .cfg_fe_iq_xc     (cfg_fe_iq_xc),
      .cfg_fe_iq_ya     (cfg_fe_iq_ya),
      .cfg_fe_iq_yb     (cfg_fe_iq_yb),
      .cfg_fe_iq_yc     (cfg_fe_iq_yc),
      .cfg_fe_agc_target(cfg_fe_agc_target),
      .cfg_fe_gain_x    (cfg_fe_gain_x),
      .cfg_fe_gain_y    (cfg_fe_gain_y),
      .cfg_fe_stat_ctrl (cfg_fe_stat_ctrl),
      .m_fe_valid       (m_fe_valid),
      .m_fe_first       (m_fe_first),
      .m_fe_epoch       (m_fe_epoch),
      .m_fe_x           (),
      .m_fe_y           (),
      .stat_fe          (),
      .evt_stat_done    (evt_stat_done)
  );

endmodule
