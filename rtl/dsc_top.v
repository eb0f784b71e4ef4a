`include "dsc_defs.vh"
`include "dsc_regs.vh"
`include "dsc_acq.vh"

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

  // shared size header, not every size is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "dsc_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam UNIT_FE = 0;
  localparam UNIT_CD = 1;
  localparam UNIT_MIMO = 2;
  localparam UNIT_ADAPT = 3;
  localparam UNIT_FOE = 4;
  localparam UNIT_CPR = 5;
  localparam UNIT_DEMAP = 6;
  localparam UNIT_TONE = 7;
  localparam UNIT_TIMING = 8;
  localparam UNIT_CDEST = 9;
  localparam UNIT_SEQ = 10;
  localparam UNIT_MON = 11;
  localparam NUM_UNITS = 12;

  localparam FE_BITS = 2 * P * `DSC_FE_W;
  localparam CD_BITS = 2 * P * `DSC_CD_W;
  localparam EQ_BITS = P * `DSC_EQ_W;
  localparam PH_BITS = SYMS * `DSC_PH_W;
  localparam TAP_BITS = 2 * `DSC_NUM_TAPS * `DSC_TAP_W;
  localparam LLR_BITS = P * `DSC_LLR_PER_SYM * `DSC_LLR_W;
  localparam SPEC_BITS = 2 * (N / 8) * (`DSC_FE_W + 4);

  // register file
  wire                        srst;
  wire                        root_tick;
  wire                        root_rst;
  wire                        root_first;
  wire [    `DSC_EPOCH_W-1:0] root_epoch;
  // unassigned words and reserved bits of the committed set have no reader
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ 32*`DSC_NUM_CFG-1:0] cfg_committed;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [32*`DSC_NUM_STAT-1:0] stat_words;
  wire [    `DSC_NUM_EVT-1:0] events;

  // tap access
  wire [                 5:0] tap_addr;
  wire [                47:0] tap_wdata;
  wire                        tap_cmd_valid;
  wire [                 2:0] tap_cmd;
  wire [                47:0] tap_rdata;
  // the register file reads TAP_BUSY from the EQ_STATUS word
  /* verilator lint_off UNUSEDSIGNAL */
  wire                        tap_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  // owned fields and clear-on-read strobes
  wire [    `DSC_NUM_OWN-1:0] own_words;
  wire [ 32*`DSC_NUM_OWN-1:0] own_value;
  wire                        own_in_force;
  wire                        stat_read_valid;
  wire [                 5:0] stat_read_index;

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
  wire [         CD_BITS-1:0] cd_x;
  wire [         CD_BITS-1:0] cd_y;

  // spectrum rows after the H_CD multiply
  wire                        spec_valid;
  wire [                 2:0] spec_row;
  wire [    `DSC_EPOCH_W-1:0] spec_epoch;
  wire [       SPEC_BITS-1:0] spec_x;
  wire [       SPEC_BITS-1:0] spec_y;
  wire                        fwd_valid;
  wire [                 2:0] fwd_row;
  wire [    `DSC_EPOCH_W-1:0] fwd_epoch;
  wire [       SPEC_BITS-1:0] fwd_x;
  wire [       SPEC_BITS-1:0] fwd_y;

  // tone and clock recovery
  wire                        tone_valid;
  wire [    `DSC_EPOCH_W-1:0] tone_epoch;
  wire [ `DSC_TONE_MAT_W-1:0] tone_wide;
  wire [    `DSC_BLOCK_W-1:0] tone_block;
  wire [ `DSC_TONE_MAT_W-1:0] tone_narrow;
  wire                        delta_valid;
  wire [                11:0] delta;
  // the sequencer forms the nco frequency from delta itself
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                19:0] delta_freq;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                        timing_lock;
  wire [            32*2-1:0] stat_tone;
  wire [            32*3-1:0] stat_timing;
  wire                        evt_timing_lock;
  wire                        clk_step_valid;
  wire                        clk_step_dir;

  // cd sweep
  wire                        sweep_start;
  wire                        sweep_abort;
  wire                        cand_valid;
  wire [      `DSC_CDV_W-1:0] cand_cd;
  wire                        cand_applied;
  wire [    `DSC_BLOCK_W-1:0] cand_block;
  wire                        sweep_done;
  wire [      `DSC_CDV_W-1:0] sweep_cd;
  // the sequencer tracks the sweep through its own handshake
  /* verilator lint_off UNUSEDSIGNAL */
  wire                        sweep_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [            32*3-1:0] stat_cdest;
  wire                        evt_cdest_done;

  // acquisition sequencer
  wire                        timing_hold;
  wire                        timing_enable;
  wire                        lol;
  wire [            32*6-1:0] stat_seq;
  wire                        evt_seq_timeout;
  wire                        evt_loss_of_lock;

  // monitor
  wire                        mon_valid;
  wire [                15:0] mon_evm_x;
  wire [                15:0] mon_evm_y;
  wire [                 7:0] mon_slips;
  wire [                23:0] mon_scale;
  wire [           32*11-1:0] stat_mon;

  // equalizer
  wire                        eq_valid;
  wire                        eq_first;
  wire [    `DSC_EPOCH_W-1:0] eq_epoch;
  wire [         EQ_BITS-1:0] eq_x;
  wire [         EQ_BITS-1:0] eq_y;
  wire [        TAP_BITS-1:0] taps;
  wire [            32*3-1:0] stat_eq;
  wire                        evt_eq_reinit;

  // frequency recovery
  wire                        foe_valid;
  wire                        foe_first;
  wire [    `DSC_EPOCH_W-1:0] foe_epoch;
  wire [         EQ_BITS-1:0] foe_x;
  wire [         EQ_BITS-1:0] foe_y;
  wire [                19:0] foe_nco;
  wire [                19:0] foe_freq;
  wire [            32*2-1:0] stat_foe;

  // carrier recovery
  wire                        cpr_valid;
  wire                        cpr_first;
  wire [    `DSC_EPOCH_W-1:0] cpr_epoch;
  wire [         EQ_BITS-1:0] cpr_x;
  wire [         EQ_BITS-1:0] cpr_y;
  wire                        ph_valid;
  wire [         PH_BITS-1:0] ph_x;
  wire [         PH_BITS-1:0] ph_y;
  wire [            32*2-1:0] stat_cpr;
  wire                        evt_cpr_slip;

  // demapper
  wire                        demap_valid;
  wire                        demap_first;
  wire [    `DSC_EPOCH_W-1:0] demap_epoch;
  wire                        llr_valid;
  wire [     `DSC_MODE_W-1:0] llr_mode;
  wire [        LLR_BITS-1:0] llr_data;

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
      .done_tick      (unit_tick[UNIT_DEMAP]),
      .done_valid     (demap_valid),
      .done_first     (demap_first),
      .done_epoch     (demap_epoch),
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
      .m_cd_y      (cd_y),
      .m_spec_valid(spec_valid),
      .m_spec_row  (spec_row),
      .m_spec_epoch(spec_epoch),
      .m_spec_x    (spec_x),
      .m_spec_y    (spec_y),
      .m_fwd_valid (fwd_valid),
      .m_fwd_row   (fwd_row),
      .m_fwd_epoch (fwd_epoch),
      .m_fwd_x     (fwd_x),
      .m_fwd_y     (fwd_y)
  );

  dsc_tone #(
      .P(P),
      .N(N)
  ) u_tone (
      .clk          (clk),
      .rst          (unit_rst[UNIT_TONE]),
      .tick         (unit_tick[UNIT_TONE]),
      .s_spec_valid (spec_valid),
      .s_spec_row   (spec_row),
      .s_spec_epoch (spec_epoch),
      .s_spec_x     (spec_x),
      .s_spec_y     (spec_y),
      .s_fwd_valid  (fwd_valid),
      .s_fwd_row    (fwd_row),
      .s_fwd_epoch  (fwd_epoch),
      .s_fwd_x      (fwd_x),
      .s_fwd_y      (fwd_y),
      .cfg_tone_ctrl(cfg_committed[32*`DSC_CFG_TONE_CTRL+:32]),
      .cfg_cd_delta (cfg_committed[32*`DSC_CFG_CD_DELTA+:32]),
      .m_tone_valid (tone_valid),
      .m_tone_block (tone_block),
      .m_tone_epoch (tone_epoch),
      .m_tone_narrow(tone_narrow),
      .m_tone_wide  (tone_wide),
      .m_delta_valid(delta_valid),
      .m_delta      (delta),
      .m_delta_freq (delta_freq),
      .stat_tone    (stat_tone)
  );

  dsc_timing u_timing (
      .clk             (clk),
      .rst             (unit_rst[UNIT_TIMING]),
      .tick            (unit_tick[UNIT_TIMING]),
      .s_tone_valid    (tone_valid),
      .s_tone_epoch    (tone_epoch),
      .s_tone_wide     (tone_wide),
      .s_hold          (timing_hold),
      .s_enable        (timing_enable),
      .cfg_timing_ctrl (cfg_committed[32*`DSC_CFG_TIMING_CTRL+:32]),
      .cfg_timing_lock (cfg_committed[32*`DSC_CFG_TIMING_LOCK+:32]),
      .m_clk_step_valid(clk_step_valid),
      .m_clk_step_dir  (clk_step_dir),
      .m_lock          (timing_lock),
      .stat_timing     (stat_timing),
      .evt_timing_lock (evt_timing_lock)
  );

  dsc_mimo #(
      .P(P)
  ) u_mimo (
      .clk       (clk),
      .rst       (unit_rst[UNIT_MIMO]),
      .tick      (unit_tick[UNIT_MIMO]),
      .s_cd_valid(cd_valid),
      .s_cd_first(cd_first),
      .s_cd_epoch(cd_epoch),
      .s_cd_x    (cd_x),
      .s_cd_y    (cd_y),
      .s_tap     (taps),
      .m_eq_valid(eq_valid),
      .m_eq_first(eq_first),
      .m_eq_epoch(eq_epoch),
      .m_eq_x    (eq_x),
      .m_eq_y    (eq_y)
  );

  dsc_adapt #(
      .P       (P),
      .PH_DELAY(PH_DELAY)
  ) u_adapt (
      .clk              (clk),
      .rst              (unit_rst[UNIT_ADAPT]),
      .tick             (unit_tick[UNIT_ADAPT]),
      .s_cd_valid       (cd_valid),
      .s_cd_x           (cd_x),
      .s_cd_y           (cd_y),
      .s_eq_valid       (eq_valid),
      .s_eq_first       (eq_first),
      .s_eq_epoch       (eq_epoch),
      .s_eq_x           (eq_x),
      .s_eq_y           (eq_y),
      .s_ph_valid       (ph_valid),
      .s_ph_x           (ph_x),
      .s_ph_y           (ph_y),
      .cfg_eq_ctrl      (cfg_committed[32*`DSC_CFG_EQ_CTRL+:32]),
      .cfg_eq_step      (cfg_committed[32*`DSC_CFG_EQ_STEP+:32]),
      .cfg_eq_cma_radius(cfg_committed[32*`DSC_CFG_EQ_CMA_RADIUS+:32]),
      .cfg_eq_dd_level  (cfg_committed[32*`DSC_CFG_EQ_DD_LEVEL+:32]),
      .cfg_eq_sing      (cfg_committed[32*`DSC_CFG_EQ_SING+:32]),
      .tap_cmd_valid    (tap_cmd_valid),
      .tap_cmd          (tap_cmd),
      .tap_addr         (tap_addr),
      .tap_wdata        (tap_wdata),
      .tap_rdata        (tap_rdata),
      .tap_busy         (tap_busy),
      .m_tap            (taps),
      .stat_eq          (stat_eq),
      .evt_eq_reinit    (evt_eq_reinit)
  );

  dsc_foe #(
      .P(P)
  ) u_foe (
      .clk         (clk),
      .rst         (unit_rst[UNIT_FOE]),
      .tick        (unit_tick[UNIT_FOE]),
      .s_eq_valid  (eq_valid),
      .s_eq_first  (eq_first),
      .s_eq_epoch  (eq_epoch),
      .s_eq_x      (eq_x),
      .s_eq_y      (eq_y),
      .cfg_foe_ctrl(cfg_committed[32*`DSC_CFG_FOE_CTRL+:32]),
      .cfg_foe_nco (cfg_committed[32*`DSC_CFG_FOE_NCO+:32]),
      .m_foe_valid (foe_valid),
      .m_foe_first (foe_first),
      .m_foe_epoch (foe_epoch),
      .m_foe_x     (foe_x),
      .m_foe_y     (foe_y),
      .m_foe_nco   (foe_nco),
      .m_foe_freq  (foe_freq),
      .stat_foe    (stat_foe)
  );

  dsc_cpr #(
      .P(P)
  ) u_cpr (
      .clk            (clk),
      .rst            (unit_rst[UNIT_CPR]),
      .tick           (unit_tick[UNIT_CPR]),
      .s_foe_valid    (foe_valid),
      .s_foe_first    (foe_first),
      .s_foe_epoch    (foe_epoch),
      .s_foe_x        (foe_x),
      .s_foe_y        (foe_y),
      .s_foe_nco      (foe_nco),
      .s_foe_freq     (foe_freq),
      .cfg_cpr_ctrl   (cfg_committed[32*`DSC_CFG_CPR_CTRL+:32]),
      .cfg_demap_ctrl (cfg_committed[32*`DSC_CFG_DEMAP_CTRL+:32]),
      .cfg_demap_level(cfg_committed[32*`DSC_CFG_DEMAP_LEVEL+:32]),
      .m_cpr_valid    (cpr_valid),
      .m_cpr_first    (cpr_first),
      .m_cpr_epoch    (cpr_epoch),
      .m_cpr_x        (cpr_x),
      .m_cpr_y        (cpr_y),
      .m_ph_valid     (ph_valid),
      .m_ph_x         (ph_x),
      .m_ph_y         (ph_y),
      .stat_cpr       (stat_cpr),
      .evt_cpr_slip   (evt_cpr_slip)
  );

  dsc_demap #(
      .P(P)
  ) u_demap (
      .clk            (clk),
      .rst            (unit_rst[UNIT_DEMAP]),
      .tick           (unit_tick[UNIT_DEMAP]),
      .s_cpr_valid    (cpr_valid),
      .s_cpr_first    (cpr_first),
      .s_cpr_epoch    (cpr_epoch),
      .s_cpr_x        (cpr_x),
      .s_cpr_y        (cpr_y),
      .cfg_demap_ctrl (cfg_committed[32*`DSC_CFG_DEMAP_CTRL+:32]),
      .cfg_demap_scale(cfg_committed[32*`DSC_CFG_DEMAP_SCALE+:32]),
      .cfg_demap_level(cfg_committed[32*`DSC_CFG_DEMAP_LEVEL+:32]),
      .m_llr_valid    (llr_valid),
      .m_llr_mode     (llr_mode),
      .m_llr_data     (llr_data),
      .m_demap_valid  (demap_valid),
      .m_demap_first  (demap_first),
      .m_demap_epoch  (demap_epoch)
  );

  dsc_cd_est u_cd_est (
      .clk             (clk),
      .rst             (unit_rst[UNIT_CDEST]),
      .tick            (unit_tick[UNIT_CDEST]),
      .s_tone_valid    (tone_valid),
      .s_tone_block    (tone_block),
      .s_tone_narrow   (tone_narrow),
      .s_tone_wide     (tone_wide),
      .cfg_cdest_ctrl  (cfg_committed[32*`DSC_CFG_CDEST_CTRL+:32]),
      .cfg_cdest_coarse(cfg_committed[32*`DSC_CFG_CDEST_COARSE+:32]),
      .cfg_cdest_fine  (cfg_committed[32*`DSC_CFG_CDEST_FINE+:32]),
      .cfg_cdest_center(cfg_committed[32*`DSC_CFG_CDEST_CENTER+:32]),
      .s_start         (sweep_start),
      .s_abort         (sweep_abort),
      .m_req_valid     (cand_valid),
      .m_req_value     (cand_cd),
      .s_ack_valid     (cand_applied),
      .s_ack_block     (cand_block),
      .m_busy          (sweep_busy),
      .m_done          (sweep_done),
      .m_result        (sweep_cd),
      .stat_cdest      (stat_cdest),
      .evt_cdest_done  (evt_cdest_done)
  );

  dsc_ctrl_seq #(
      .P(P),
      .N(N)
  ) u_seq (
      .clk              (clk),
      .rst              (unit_rst[UNIT_SEQ]),
      .tick             (unit_tick[UNIT_SEQ]),
      .cfg_seq_ctrl     (cfg_committed[32*`DSC_CFG_SEQ_CTRL+:32]),
      .cfg_seq_cd       (cfg_committed[32*`DSC_CFG_SEQ_CD+:32]),
      .cfg_seq_timeout_a(cfg_committed[32*`DSC_CFG_SEQ_TIMEOUT_A+:32]),
      .cfg_seq_timeout_b(cfg_committed[32*`DSC_CFG_SEQ_TIMEOUT_B+:32]),
      .cfg_seq_timeout_c(cfg_committed[32*`DSC_CFG_SEQ_TIMEOUT_C+:32]),
      .cfg_seq_timeout_d(cfg_committed[32*`DSC_CFG_SEQ_TIMEOUT_D+:32]),
      .cfg_seq_dwell    (cfg_committed[32*`DSC_CFG_SEQ_DWELL+:32]),
      .cfg_seq_lock     (cfg_committed[32*`DSC_CFG_SEQ_LOCK+:32]),
      .cfg_seq_lol      (cfg_committed[32*`DSC_CFG_SEQ_LOL+:32]),
      .cfg_demap_ctrl   (cfg_committed[32*`DSC_CFG_DEMAP_CTRL+:32]),
      .own_in_force     (own_in_force),
      .own_words        (own_words),
      .own_value        (own_value),
      .tone_valid       (delta_valid),
      .tone_delta       (delta),
      .sweep_start      (sweep_start),
      .cand_valid       (cand_valid),
      .cand_cd          (cand_cd),
      .cand_applied     (cand_applied),
      .cand_block       (cand_block),
      .sweep_abort      (sweep_abort),
      .sweep_done       (sweep_done),
      .sweep_cd         (sweep_cd),
      .timing_lock      (timing_lock),
      .timing_hold      (timing_hold),
      .timing_enable    (timing_enable),
      .eq_reinit_count  (stat_eq[32+:16]),
      .mon_valid        (mon_valid),
      .mon_evm_x        (mon_evm_x),
      .mon_evm_y        (mon_evm_y),
      .mon_slips        (mon_slips),
      .mon_scale        (mon_scale),
      .lol              (lol),
      .stat_read_valid  (stat_read_valid),
      .stat_read_index  (stat_read_index),
      .stat_seq         (stat_seq),
      .evt_seq_timeout  (evt_seq_timeout),
      .evt_loss_of_lock (evt_loss_of_lock)
  );

  dsc_monitor #(
      .P(P)
  ) u_monitor (
      .clk             (clk),
      .rst             (unit_rst[UNIT_MON]),
      .tick            (unit_tick[UNIT_MON]),
      .s_cpr_valid     (cpr_valid),
      .s_cpr_first     (cpr_first),
      .s_cpr_epoch     (cpr_epoch),
      .s_cpr_x         (cpr_x),
      .s_cpr_y         (cpr_y),
      .s_tap           (taps),
      .foe_estimate    (stat_foe[0+:32]),
      .foe_freq        (stat_foe[32+:32]),
      .cpr_slip_count  (stat_cpr[0+:32]),
      .cfg_mon_ctrl    (cfg_committed[32*`DSC_CFG_MON_CTRL+:32]),
      .cfg_mon_llr_gain(cfg_committed[32*`DSC_CFG_MON_LLR_GAIN+:32]),
      .cfg_cd_value    (cfg_committed[32*`DSC_CFG_CD_VALUE+:32]),
      .cfg_eq_dd_level (cfg_committed[32*`DSC_CFG_EQ_DD_LEVEL+:32]),
      .cfg_demap_ctrl  (cfg_committed[32*`DSC_CFG_DEMAP_CTRL+:32]),
      .cfg_demap_level (cfg_committed[32*`DSC_CFG_DEMAP_LEVEL+:32]),
      .lol             (lol),
      .stat_read_valid (stat_read_valid),
      .stat_read_index (stat_read_index),
      .m_mon_valid     (mon_valid),
      .m_mon_evm_x     (mon_evm_x),
      .m_mon_evm_y     (mon_evm_y),
      .m_mon_slips     (mon_slips),
      .m_mon_scale     (mon_scale),
      .stat_mon        (stat_mon)
  );

  // status words
  reg [32*`DSC_NUM_STAT-1:0] stat_all;

  always @* begin
    stat_all = {(32 * `DSC_NUM_STAT) {1'b0}};
    stat_all[32*`DSC_STAT_FE_XII+:32*9] = stat_fe;
    stat_all[32*`DSC_STAT_EQ_STATUS+:32*3] = stat_eq;
    stat_all[32*`DSC_STAT_FOE_ESTIMATE+:32*2] = stat_foe;
    stat_all[32*`DSC_STAT_CPR_SLIP_COUNT+:32*2] = stat_cpr;
    stat_all[32*`DSC_STAT_TONE_DELTA+:32*2] = stat_tone;
    stat_all[32*`DSC_STAT_TIMING_STATUS+:32*3] = stat_timing;
    stat_all[32*`DSC_STAT_CDEST_STATUS+:32*3] = stat_cdest;
    stat_all[32*`DSC_STAT_MON_SNR+:32*8] = stat_mon[0+:32*8];
    stat_all[32*`DSC_STAT_SEQ_STATE+:32*6] = stat_seq;
    stat_all[32*`DSC_STAT_MON_LOL_COUNT+:32*3] = stat_mon[32*8+:32*3];
  end

  assign stat_words = stat_all;

  // events; COMMIT_DONE is raised inside the register file
  assign events[`DSC_EVT_COMMIT_DONE] = 1'b0;
  assign events[`DSC_EVT_STAT_DONE] = evt_stat_done;
  assign events[`DSC_EVT_EQ_REINIT] = evt_eq_reinit;
  assign events[`DSC_EVT_CPR_SLIP] = evt_cpr_slip;
  assign events[`DSC_EVT_TIMING_LOCK] = evt_timing_lock;
  assign events[`DSC_EVT_CDEST_DONE] = evt_cdest_done;
  assign events[`DSC_EVT_SEQ_TIMEOUT] = evt_seq_timeout;
  assign events[`DSC_EVT_LOSS_OF_LOCK] = evt_loss_of_lock;

  // llr port
  assign m_llr_valid = llr_valid;
  assign m_llr_mode = llr_mode;
  assign m_llr_data = llr_data;

  // clock synthesizer port
  assign m_clk_step_valid = clk_step_valid;
  assign m_clk_step_dir = clk_step_dir;

endmodule
