`include "dsc_defs.vh"

// data outputs left open, so that a flat synthesis keeps only the control cone
module dsc_gate_adapt #(
    parameter P = 16,
    parameter PH_DELAY = 49
) (
    input                      clk,
    input                      rst,
    input                      tick,
    input                      s_cd_valid,
    input  [2*P*`DSC_CD_W-1:0] s_cd_x,
    input  [2*P*`DSC_CD_W-1:0] s_cd_y,
    input                      s_eq_valid,
    input                      s_eq_first,
    input  [ `DSC_EPOCH_W-1:0] s_eq_epoch,
    input  [  P*`DSC_EQ_W-1:0] s_eq_x,
    input  [  P*`DSC_EQ_W-1:0] s_eq_y,
    input                      s_ph_valid,
    input  [P/2*`DSC_PH_W-1:0] s_ph_x,
    input  [P/2*`DSC_PH_W-1:0] s_ph_y,
    input  [             31:0] cfg_eq_ctrl,
    input  [             31:0] cfg_eq_step,
    input  [             31:0] cfg_eq_cma_radius,
    input  [             31:0] cfg_eq_dd_level,
    input  [             31:0] cfg_eq_sing,
    input                      tap_cmd_valid,
    input  [              2:0] tap_cmd,
    input  [              5:0] tap_addr,
    input  [             47:0] tap_wdata,
    output                     tap_busy
);

  dsc_adapt #(
      .P       (P),
      .PH_DELAY(PH_DELAY)
  ) u_adapt (
      .clk              (clk),
      .rst              (rst),
      .tick             (tick),
      .s_cd_valid       (s_cd_valid),
      .s_cd_x           (s_cd_x),
      .s_cd_y           (s_cd_y),
      .s_eq_valid       (s_eq_valid),
      .s_eq_first       (s_eq_first),
      .s_eq_epoch       (s_eq_epoch),
      .s_eq_x           (s_eq_x),
      .s_eq_y           (s_eq_y),
      .s_ph_valid       (s_ph_valid),
      .s_ph_x           (s_ph_x),
      .s_ph_y           (s_ph_y),
      .cfg_eq_ctrl      (cfg_eq_ctrl),
      .cfg_eq_step      (cfg_eq_step),
      .cfg_eq_cma_radius(cfg_eq_cma_radius),
      .cfg_eq_dd_level  (cfg_eq_dd_level),
      .cfg_eq_sing      (cfg_eq_sing),
      .tap_cmd_valid    (tap_cmd_valid),
      .tap_cmd          (tap_cmd),
      .tap_addr         (tap_addr),
      .tap_wdata        (tap_wdata),
      .tap_rdata        (),
      .tap_busy         (tap_busy),
      .m_tap            (),
      .stat_eq          (),
      .evt_eq_reinit    ()
  );

endmodule
