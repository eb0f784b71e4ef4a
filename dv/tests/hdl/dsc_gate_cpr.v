`include "dsc_defs.vh"

// data outputs left open, so that a flat synthesis keeps only the control cone
module dsc_gate_cpr #(
    parameter P = 16
) (
    input                    clk,
    input                    rst,
    input                    tick,
    input                    s_foe_valid,
    input                    s_foe_first,
    input  [            1:0] s_foe_epoch,
    input  [P*`DSC_EQ_W-1:0] s_foe_x,
    input  [P*`DSC_EQ_W-1:0] s_foe_y,
    input  [           19:0] s_foe_nco,
    input  [           19:0] s_foe_freq,
    input  [           31:0] cfg_cpr_ctrl,
    input  [           31:0] cfg_demap_ctrl,
    input  [           31:0] cfg_demap_level,
    output                   m_cpr_valid,
    output                   m_cpr_first,
    output [            1:0] m_cpr_epoch,
    output                   m_ph_valid
);

  dsc_cpr #(
      .P(P)
  ) u_cpr (
      .clk            (clk),
      .rst            (rst),
      .tick           (tick),
      .s_foe_valid    (s_foe_valid),
      .s_foe_first    (s_foe_first),
      .s_foe_epoch    (s_foe_epoch),
      .s_foe_x        (s_foe_x),
      .s_foe_y        (s_foe_y),
      .s_foe_nco      (s_foe_nco),
      .s_foe_freq     (s_foe_freq),
      .cfg_cpr_ctrl   (cfg_cpr_ctrl),
      .cfg_demap_ctrl (cfg_demap_ctrl),
      .cfg_demap_level(cfg_demap_level),
      .m_cpr_valid    (m_cpr_valid),
      .m_cpr_first    (m_cpr_first),
      .m_cpr_epoch    (m_cpr_epoch),
      .m_cpr_x        (),
      .m_cpr_y        (),
      .m_ph_valid     (m_ph_valid),
      .m_ph_x         (),
      .m_ph_y         (),
      .stat_cpr       (),
      .evt_cpr_slip   ()
  );

endmodule
