`include "dsc_defs.vh"
`include "dsc_regs.vh"

module dsc_top #(
    parameter P = 160,
    parameter N = 2048
) (
    input                                      clk,
    input                                      rst,
    input                                      s_adc_valid,
    input  [               4*P*`DSC_ADC_W-1:0] s_adc_data,
    output                                     m_llr_valid,
    output [                  `DSC_MODE_W-1:0] m_llr_mode,
    output [P*`DSC_LLR_PER_SYM*`DSC_LLR_W-1:0] m_llr_data,
    output                                     m_clk_step_valid,
    output                                     m_clk_step_dir,
    input                                      s_apb_psel,
    input                                      s_apb_penable,
    input                                      s_apb_pwrite,
    input  [                  `DSC_APB_AW-1:0] s_apb_paddr,
    input  [                             31:0] s_apb_pwdata,
    output [                             31:0] s_apb_prdata,
    output                                     s_apb_pready,
    output                                     s_apb_pslverr,
    output                                     irq
);

  localparam UNIT_FE = 0;
  localparam UNIT_CD = 1;
  localparam NUM_UNITS = 2;

  localparam FE_BITS = 2 * P * `DSC_FE_W;
  localparam CD_BITS = 2 * P * `DSC_CD_W;

  // register file
  wire                        srst;
  wire                        root_tick;
  wire                        root_rst;
  wire                        root_first;
  wire [    `DSC_EPOCH_W-1:0] root_epoch;
  // words of units that are not built yet are not read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ 32*`DSC_NUM_CFG-1:0] cfg_committed;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [32*`DSC_NUM_STAT-1:0] stat_words;
  wire [    `DSC_NUM_EVT-1:0] events;

  // tap access, for the equalizer, which is not built yet
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                 5:0] tap_addr;
  wire [                47:0] tap_wdata;
  wire                        tap_cmd_valid;
  wire [                 2:0] tap_cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [                47:0] tap_rdata;

  // sequencer and monitor, which are not in the build yet
  wire [    `DSC_NUM_OWN-1:0] own_words;
  wire [ 32*`DSC_NUM_OWN-1:0] own_value;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                        own_in_force;
  wire                        stat_read_valid;
  wire [                 5:0] stat_read_index;
  /* verilator lint_on UNUSEDSIGNAL */

  // tick tree
  wire [       NUM_UNITS-1:0] unit_tick;
  wire [       NUM_UNITS-1:0] unit_rst;
  wire                        adc_first;
  wire [    `DSC_EPOCH_W-1:0] adc_epoch;
  wire [  4*P*`DSC_ADC_W-1:0] adc_data;

  // front end
  wire                        fe_valid;
  wire                        fe_first;
  wire [    `DSC_EPOCH_W-1:0] fe_epoch;
  wire [         FE_BITS-1:0] fe_x;
  wire [         FE_BITS-1:0] fe_y;
  wire [            32*9-1:0] stat_fe;
  wire                        evt_stat_done;

  // cd compensation
  wire                        cd_valid;
  wire                        cd_first;
  wire [    `DSC_EPOCH_W-1:0] cd_epoch;
  // the cd output feeds the equalizer, which is not built yet
  /* verilator lint_off UNUSEDSIGNAL */
  wire [         CD_BITS-1:0] cd_x;
  wire [         CD_BITS-1:0] cd_y;
  /* verilator lint_on UNUSEDSIGNAL */

  dsc_ctrl #(
      .P(P),
      .N(N)
  ) u_ctrl (
      .clk            (clk),
      .rst            (rst),
      .s_apb_psel     (s_apb_psel),
      .s_apb_penable  (s_apb_penable),
      .s_apb_pwrite   (s_apb_pwrite),
      .s_apb_paddr    (s_apb_paddr),
      .s_apb_pwdata   (s_apb_pwdata),
      .s_apb_prdata   (s_apb_prdata),
      .s_apb_pready   (s_apb_pready),
      .s_apb_pslverr  (s_apb_pslverr),
      .irq            (irq),
      .srst           (srst),
      .root_tick      (root_tick),
      .root_rst       (root_rst),
      .root_first     (root_first),
      .root_epoch     (root_epoch),
      .cfg_committed  (cfg_committed),
      .done_tick      (unit_tick[UNIT_CD]),
      .done_valid     (cd_valid),
      .done_first     (cd_first),
      .done_epoch     (cd_epoch),
      .stat_words     (stat_words),
      .events         (events),
      .tap_addr       (tap_addr),
      .tap_wdata      (tap_wdata),
      .tap_cmd_valid  (tap_cmd_valid),
      .tap_cmd        (tap_cmd),
      .tap_rdata      (tap_rdata),
      .own_words      (own_words),
      .own_value      (own_value),
      .own_in_force   (own_in_force),
      .stat_read_valid(stat_read_valid),
      .stat_read_index(stat_read_index)
  );

  dsc_tick #(
      .P        (P),
      .NUM_UNITS(NUM_UNITS)
  ) u_tick (
      .clk        (clk),
      .rst        (rst),
      .srst       (srst),
      .s_adc_valid(s_adc_valid),
      .s_adc_data (s_adc_data),
      .root_first (root_first),
      .root_epoch (root_epoch),
      .root_tick  (root_tick),
      .root_rst   (root_rst),
      .unit_tick  (unit_tick),
      .unit_rst   (unit_rst),
      .m_adc_first(adc_first),
      .m_adc_epoch(adc_epoch),
      .m_adc_data (adc_data)
  );

  dsc_frontend #(
      .P(P)
  ) u_fe (
      .clk              (clk),
      .rst              (unit_rst[UNIT_FE]),
      .tick             (unit_tick[UNIT_FE]),
      .s_adc_valid      (unit_tick[UNIT_FE]),
      .s_adc_first      (adc_first),
      .s_adc_epoch      (adc_epoch),
      .s_adc_data       (adc_data),
      .cfg_fe_ctrl      (cfg_committed[32*`DSC_CFG_FE_CTRL+:32]),
      .cfg_fe_skew      (cfg_committed[32*`DSC_CFG_FE_SKEW+:32]),
      .cfg_fe_iq_xa     (cfg_committed[32*`DSC_CFG_FE_IQ_XA+:32]),
      .cfg_fe_iq_xb     (cfg_committed[32*`DSC_CFG_FE_IQ_XB+:32]),
      .cfg_fe_iq_xc     (cfg_committed[32*`DSC_CFG_FE_IQ_XC+:32]),
      .cfg_fe_iq_ya     (cfg_committed[32*`DSC_CFG_FE_IQ_YA+:32]),
      .cfg_fe_iq_yb     (cfg_committed[32*`DSC_CFG_FE_IQ_YB+:32]),
      .cfg_fe_iq_yc     (cfg_committed[32*`DSC_CFG_FE_IQ_YC+:32]),
      .cfg_fe_agc_target(cfg_committed[32*`DSC_CFG_FE_AGC_TARGET+:32]),
      .cfg_fe_gain_x    (cfg_committed[32*`DSC_CFG_FE_GAIN_X+:32]),
      .cfg_fe_gain_y    (cfg_committed[32*`DSC_CFG_FE_GAIN_Y+:32]),
      .cfg_fe_stat_ctrl (cfg_committed[32*`DSC_CFG_FE_STAT_CTRL+:32]),
      .m_fe_valid       (fe_valid),
      .m_fe_first       (fe_first),
      .m_fe_epoch       (fe_epoch),
      .m_fe_x           (fe_x),
      .m_fe_y           (fe_y),
      .stat_fe          (stat_fe),
      .evt_stat_done    (evt_stat_done)
  );

  dsc_cd #(
      .P(P),
      .N(N)
  ) u_cd (
      .clk         (clk),
      .rst         (unit_rst[UNIT_CD]),
      .tick        (unit_tick[UNIT_CD]),
      .s_fe_valid  (fe_valid),
      .s_fe_first  (fe_first),
      .s_fe_epoch  (fe_epoch),
      .s_fe_x      (fe_x),
      .s_fe_y      (fe_y),
      .cfg_cd_value(cfg_committed[32*`DSC_CFG_CD_VALUE+:32]),
      .cfg_cd_scale(cfg_committed[32*`DSC_CFG_CD_SCALE+:32]),
      .cfg_cd_delta(cfg_committed[32*`DSC_CFG_CD_DELTA+:32]),
      .m_cd_valid  (cd_valid),
      .m_cd_first  (cd_first),
      .m_cd_epoch  (cd_epoch),
      .m_cd_x      (cd_x),
      .m_cd_y      (cd_y)
  );

  // status and events
  assign stat_words[32*9-1:0] = stat_fe;
  assign stat_words[32*`DSC_NUM_STAT-1:32*9] = {(32 * (`DSC_NUM_STAT - 9)) {1'b0}};

  assign events[`DSC_EVT_COMMIT_DONE] = 1'b0;
  assign events[`DSC_EVT_STAT_DONE] = evt_stat_done;
  assign events[`DSC_NUM_EVT-1:`DSC_EVT_STAT_DONE+1] = {(`DSC_NUM_EVT - `DSC_EVT_STAT_DONE - 1) {1'b0}};

  // equalizer, carrier recovery, demapper and clock recovery are not built yet
  assign tap_rdata = 48'd0;
  assign own_words = {`DSC_NUM_OWN{1'b0}};
  assign own_value = {(32 * `DSC_NUM_OWN) {1'b0}};
  assign m_llr_valid = 1'b0;
  assign m_llr_mode = `DSC_MODE_QPSK;
  assign m_llr_data = {(P * `DSC_LLR_PER_SYM * `DSC_LLR_W) {1'b0}};
  assign m_clk_step_valid = 1'b0;
  assign m_clk_step_dir = 1'b0;

endmodule
