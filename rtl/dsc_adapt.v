`include "dsc_defs.vh"

module dsc_adapt #(
    parameter P = 160,
    parameter PH_DELAY = 12
) (
    input                                   clk,
    input                                   rst,
    input                                   tick,
    input                                   s_cd_valid,
    input  [             2*P*`DSC_CD_W-1:0] s_cd_x,
    input  [             2*P*`DSC_CD_W-1:0] s_cd_y,
    input                                   s_eq_valid,
    input                                   s_eq_first,
    input  [              `DSC_EPOCH_W-1:0] s_eq_epoch,
    input  [               P*`DSC_EQ_W-1:0] s_eq_x,
    input  [               P*`DSC_EQ_W-1:0] s_eq_y,
    input                                   s_ph_valid,
    input  [             P/2*`DSC_PH_W-1:0] s_ph_x,
    input  [             P/2*`DSC_PH_W-1:0] s_ph_y,
    // reserved bits of the configuration words are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  [                          31:0] cfg_eq_ctrl,
    input  [                          31:0] cfg_eq_step,
    input  [                          31:0] cfg_eq_cma_radius,
    input  [                          31:0] cfg_eq_dd_level,
    input  [                          31:0] cfg_eq_sing,
    /* verilator lint_on UNUSEDSIGNAL */
    input                                   tap_cmd_valid,
    input  [                           2:0] tap_cmd,
    input  [                           5:0] tap_addr,
    input  [                          47:0] tap_wdata,
    output [                          47:0] tap_rdata,
    output                                  tap_busy,
    output [2*`DSC_NUM_TAPS*`DSC_TAP_W-1:0] m_tap,
    output [                      32*3-1:0] stat_eq,
    output                                  evt_eq_reinit
);

  localparam SYMS = P / 2;
  localparam G = (P >= 80) ? 4 : 2;
  localparam S = SYMS / G;
  localparam ROT_W = (S > 1) ? $clog2(S) : 1;
  localparam TAPS = 15;
  localparam NT = `DSC_NUM_TAPS;
  localparam HIST = TAPS - 1;
  localparam EXT = P + HIST - 1;
  localparam CW = `DSC_CD_W;
  localparam WW = `DSC_WIN_W;
  localparam SHIFT = CW - WW;
  localparam YW = `DSC_EQ_W;
  localparam PW = `DSC_PH_W;
  localparam TW = `DSC_TAP_W;
  localparam BW = 24;
  localparam SUM_W = 27;
  localparam ROUND_W = 25;
  localparam ERR_SUM_W = 12 + 1 + $clog2(G);
  localparam FILTERS = 4;
  localparam WIN_BITS = 2 * TAPS * WW;
  localparam SLOT_BITS = 2 * WIN_BITS;
  localparam WIN_DEPTH = PH_DELAY + 12;
  localparam HOLDOFF = PH_DELAY + 17;
  localparam HOLD_W = $clog2(HOLDOFF + 1);
  localparam FIELD_W = 67;
  localparam SIDE_STAGES = 9;

  localparam integer ROT_LAST_INT = S - 1;
  localparam [ROT_W-1:0] ROT_LAST = ROT_LAST_INT[ROT_W-1:0];
  localparam [5:0] NT_ADDR = NT;

  localparam [1:0] MODE_HOLD = 2'd0;
  localparam [1:0] MODE_CMA = 2'd1;
  localparam [1:0] MODE_DD = 2'd2;
  localparam [1:0] MODE_RDE = 2'd3;

  localparam [2:0] OP_WRITE = 3'b001;
  localparam [2:0] OP_SNAP = 3'b010;
  localparam [2:0] OP_INIT = 3'b100;

  localparam CENTRE = TAPS / 2;
  localparam signed [BW-1:0] UNIT = 24'sh40_0000;
  localparam [TW-1:0] UNIT_TAP = UNIT[BW-1-:TW];
  localparam signed [BW-1:0] BANK_MAX = 24'sh7f_ffff;
  localparam signed [BW-1:0] BANK_MIN = -24'sh80_0000;
  localparam signed [SUM_W-1:0] SUM_MAX = 27'sh07f_ffff;
  localparam signed [SUM_W-1:0] SUM_MIN = -27'sh080_0000;

  // field bundle: mode, mu_cma, mu_dd, radius, level, threshold, period, qam_dd, leak
  wire [FIELD_W-1:0] cfg_fields = {
    cfg_eq_step[20:16],
    cfg_eq_ctrl[2],
    cfg_eq_sing[23:16],
    cfg_eq_sing[15:0],
    cfg_eq_dd_level[8:0],
    cfg_eq_cma_radius[15:0],
    cfg_eq_step[12:8],
    cfg_eq_step[4:0],
    cfg_eq_ctrl[1:0]
  };

  // input windows of the chosen positions
  reg [2*HIST*CW-1:0] hist_x_reg;
  reg [2*HIST*CW-1:0] hist_y_reg;
  reg [ROT_W-1:0] cd_rot_reg;

  always @(posedge clk) begin
    if (rst) begin
      hist_x_reg <= {2 * HIST * CW{1'b0}};
      hist_y_reg <= {2 * HIST * CW{1'b0}};
      cd_rot_reg <= {ROT_W{1'b0}};
    end else if (tick && s_cd_valid) begin
      hist_x_reg <= s_cd_x[2*P*CW-1-:2*HIST*CW];
      hist_y_reg <= s_cd_y[2*P*CW-1-:2*HIST*CW];
      cd_rot_reg <= (cd_rot_reg == ROT_LAST) ? {ROT_W{1'b0}} : cd_rot_reg + 1'b1;
    end
  end

  wire [2*EXT*CW-1:0] ext_x = {s_cd_x[2*(P-1)*CW-1:0], hist_x_reg};
  wire [2*EXT*CW-1:0] ext_y = {s_cd_y[2*(P-1)*CW-1:0], hist_y_reg};

  // Slot g holds the x window then the y window, element j is sample 2k - j.
  // A window keeps the upper WW bits of each part, so the lower bits of the
  // cd words and of the history go unread.
  reg [G*SLOT_BITS-1:0] win_select;

  always @* begin : win_select_loop
    integer g;
    integer r;
    integer j;
    win_select = {G * SLOT_BITS{1'b0}};
    for (g = 0; g < G; g = g + 1) begin
      for (r = 0; r < S; r = r + 1) begin
        if (cd_rot_reg == r[ROT_W-1:0]) begin
          for (j = 0; j < TAPS; j = j + 1) begin
            win_select[g*SLOT_BITS+2*j*WW+:WW] = ext_x[2*(2*(g*S+r)-j+HIST)*CW+SHIFT+:WW];
            win_select[g*SLOT_BITS+(2*j+1)*WW+:WW] = ext_x[(2*(2*(g*S+r)-j+HIST)+1)*CW+SHIFT+:WW];
            win_select[g*SLOT_BITS+WIN_BITS+2*j*WW+:WW] = ext_y[2*(2*(g*S+r)-j+HIST)*CW+SHIFT+:WW];
            win_select[g*SLOT_BITS+WIN_BITS+(2*j+1)*WW+:WW] =
                ext_y[(2*(2*(g*S+r)-j+HIST)+1)*CW+SHIFT+:WW];
          end
        end
      end
    end
  end

  // windows wait until the error of their word is formed
  reg [G*SLOT_BITS-1:0] win_line_reg[0:WIN_DEPTH-1];

  always @(posedge clk) begin : win_line_loop
    integer i;
    if (tick) begin
      win_line_reg[0] <= win_select;
      for (i = 1; i < WIN_DEPTH; i = i + 1) win_line_reg[i] <= win_line_reg[i-1];
    end
  end

  wire [ G*SLOT_BITS-1:0] win_e6 = win_line_reg[WIN_DEPTH-1];

  // own configuration copy
  reg  [`DSC_EPOCH_W-1:0] epoch_reg;
  reg  [     FIELD_W-1:0] fields_reg;

  wire                    load = s_eq_valid && s_eq_first && (s_eq_epoch != epoch_reg);
  wire [     FIELD_W-1:0] fields_next = load ? cfg_fields : fields_reg;

  always @(posedge clk) begin
    if (rst) begin
      epoch_reg  <= {`DSC_EPOCH_W{1'b0}};
      fields_reg <= cfg_fields;
    end else if (tick && load) begin
      epoch_reg  <= s_eq_epoch;
      fields_reg <= cfg_fields;
    end
  end

  // equalizer outputs of the chosen positions
  reg [ROT_W-1:0] eq_rot_reg;

  always @(posedge clk) begin
    if (rst) eq_rot_reg <= {ROT_W{1'b0}};
    else if (tick && s_eq_valid)
      eq_rot_reg <= (eq_rot_reg == ROT_LAST) ? {ROT_W{1'b0}} : eq_rot_reg + 1'b1;
  end

  reg [G*4*YW-1:0] out_select;

  always @* begin : out_select_loop
    integer g;
    integer r;
    out_select = {G * 4 * YW{1'b0}};
    for (g = 0; g < G; g = g + 1) begin
      for (r = 0; r < S; r = r + 1) begin
        if (eq_rot_reg == r[ROT_W-1:0]) begin
          out_select[g*4*YW+:2*YW]      = s_eq_x[2*(g*S+r)*YW+:2*YW];
          out_select[g*4*YW+2*YW+:2*YW] = s_eq_y[2*(g*S+r)*YW+:2*YW];
        end
      end
    end
  end

  // outputs wait for their phase
  localparam EQ_LINE_W = 1 + ROT_W + G * 4 * YW + FIELD_W;

  reg [PH_DELAY-1:0] eq_valid_line_reg;
  reg [EQ_LINE_W-1:0] eq_line_reg[0:PH_DELAY-1];

  always @(posedge clk) begin : eq_valid_line_loop
    integer i;
    if (rst) eq_valid_line_reg <= {PH_DELAY{1'b0}};
    else if (tick) begin
      eq_valid_line_reg[0] <= s_eq_valid;
      for (i = 1; i < PH_DELAY; i = i + 1) eq_valid_line_reg[i] <= eq_valid_line_reg[i-1];
    end
  end

  always @(posedge clk) begin : eq_line_loop
    integer i;
    if (tick) begin
      eq_line_reg[0] <= {fields_next, out_select, eq_rot_reg, load};
      for (i = 1; i < PH_DELAY; i = i + 1) eq_line_reg[i] <= eq_line_reg[i-1];
    end
  end

  wire                 line_valid = eq_valid_line_reg[PH_DELAY-1];
  wire [EQ_LINE_W-1:0] line_word = eq_line_reg[PH_DELAY-1];
  wire                 line_loaded = line_word[0];
  wire [    ROT_W-1:0] line_rot = line_word[1+:ROT_W];
  wire [   G*4*YW-1:0] line_out = line_word[1+ROT_W+:G*4*YW];
  wire [  FIELD_W-1:0] line_fields = line_word[1+ROT_W+G*4*YW+:FIELD_W];

  wire [          1:0] line_mode = line_fields[1:0];
  wire [          4:0] line_mu_cma = line_fields[6:2];
  wire [          4:0] line_mu_dd = line_fields[11:7];
  wire [         15:0] line_radius = line_fields[27:12];
  wire [          8:0] line_level = line_fields[36:28];
  wire [         23:0] line_sing = line_fields[60:37];
  wire                 line_qam_dd = line_fields[61];
  wire [          4:0] line_leak = line_fields[66:62];

  // phases of the chosen positions
  reg  [   G*2*PW-1:0] phase_select;

  always @* begin : phase_select_loop
    integer g;
    integer r;
    phase_select = {G * 2 * PW{1'b0}};
    for (g = 0; g < G; g = g + 1) begin
      for (r = 0; r < S; r = r + 1) begin
        if (line_rot == r[ROT_W-1:0]) begin
          phase_select[2*g*PW+:PW]     = s_ph_x[(g*S+r)*PW+:PW];
          phase_select[(2*g+1)*PW+:PW] = s_ph_y[(g*S+r)*PW+:PW];
        end
      end
    end
  end

  // effective mode, forced to cma after a re-seed until the next load
  reg force_cma_reg;

  wire [1:0] base_mode = line_mode;
  wire forced = force_cma_reg && !line_loaded && (base_mode != MODE_HOLD);
  wire [1:0] entry_mode = forced ? MODE_CMA :
                          (base_mode == MODE_DD && !s_ph_valid) ? MODE_HOLD : base_mode;
  wire entry_grid = (entry_mode == MODE_RDE) && line_qam_dd && s_ph_valid;
  wire [4:0] entry_mu = (entry_mode == MODE_DD || entry_grid) ? line_mu_dd : line_mu_cma;

  // capture stage
  reg [G*4*YW-1:0] out_e1_reg;
  reg [G*2*PW-1:0] phase_e1_reg;
  reg [15:0] radius_e1_reg;
  reg [8:0] level_e1_reg;
  reg dd_e1_reg;
  reg rde_e1_reg;
  reg grid_e1_reg;

  always @(posedge clk) begin
    if (tick) begin
      out_e1_reg    <= line_out;
      phase_e1_reg  <= phase_select;
      radius_e1_reg <= line_radius;
      level_e1_reg  <= line_level;
      dd_e1_reg     <= (entry_mode == MODE_DD);
      rde_e1_reg    <= (entry_mode == MODE_RDE);
      grid_e1_reg   <= entry_grid;
    end
  end

  // sideband of the error and gradient pipeline, index 0 is the capture stage
  localparam SIDE_W = 2 + 5 + 24 + 5;

  reg [SIDE_STAGES-1:0] side_valid_reg;
  reg [SIDE_W-1:0] side_reg[0:SIDE_STAGES-1];

  always @(posedge clk) begin : side_valid_loop
    integer i;
    if (rst) side_valid_reg <= {SIDE_STAGES{1'b0}};
    else if (tick) begin
      side_valid_reg[0] <= line_valid;
      for (i = 1; i < SIDE_STAGES; i = i + 1) side_valid_reg[i] <= side_valid_reg[i-1];
    end
  end

  always @(posedge clk) begin : side_loop
    integer i;
    if (tick) begin
      side_reg[0] <= {line_leak, line_sing, entry_mu, entry_mode};
      for (i = 1; i < SIDE_STAGES; i = i + 1) side_reg[i] <= side_reg[i-1];
    end
  end

  // errors, slot g output x then y
  wire [G*2*24-1:0] err_e6;

  genvar gv;
  genvar pv;

  generate
    for (gv = 0; gv < G; gv = gv + 1) begin : g_slot
      for (pv = 0; pv < 2; pv = pv + 1) begin : g_pol
        dsc_adapt_err u_err (
            .clk     (clk),
            .tick    (tick),
            .s_out   (out_e1_reg[(2*gv+pv)*2*YW+:2*YW]),
            .s_phase (phase_e1_reg[(2*gv+pv)*PW+:PW]),
            .s_radius(radius_e1_reg),
            .s_level (level_e1_reg),
            .s_dd    (dd_e1_reg),
            .s_rde   (rde_e1_reg),
            .s_grid  (grid_e1_reg),
            .m_err   (err_e6[(2*gv+pv)*24+:24])
        );
      end
    end
  endgenerate

  // error sums of each output over the positions, for the midpoint part of the gradients
  reg signed [ERR_SUM_W-1:0] err_diff_e6[0:1];
  reg signed [ERR_SUM_W-1:0] err_sum_e6 [0:1];

  always @* begin : err_sum_loop
    integer p;
    integer g;
    reg signed [ERR_SUM_W-1:0] err_re;
    reg signed [ERR_SUM_W-1:0] err_im;
    for (p = 0; p < 2; p = p + 1) begin
      err_diff_e6[p] = 0;
      err_sum_e6[p]  = 0;
      for (g = 0; g < G; g = g + 1) begin
        err_re = {{(ERR_SUM_W - 12) {err_e6[(2*g+p)*24+11]}}, err_e6[(2*g+p)*24+:12]};
        err_im = {{(ERR_SUM_W - 12) {err_e6[(2*g+p)*24+23]}}, err_e6[(2*g+p)*24+12+:12]};
        err_diff_e6[p] = err_diff_e6[p] + err_re - err_im;
        err_sum_e6[p] = err_sum_e6[p] + err_re + err_im;
      end
    end
  end

  reg signed [ERR_SUM_W-1:0] err_diff_e7_reg[0:1];
  reg signed [ERR_SUM_W-1:0] err_sum_e7_reg [0:1];

  always @(posedge clk) begin
    if (tick) begin
      err_diff_e7_reg[0] <= err_diff_e6[0];
      err_diff_e7_reg[1] <= err_diff_e6[1];
      err_sum_e7_reg[0]  <= err_sum_e6[0];
      err_sum_e7_reg[1]  <= err_sum_e6[1];
    end
  end

  // rounding constant of the step shift, formed one stage ahead of the last sum
  wire [4:0] mu_e7 = side_reg[6][6:2];
  wire [4:0] mu_e7_clamped = (mu_e7 > 5'd25) ? 5'd25 : mu_e7;
  wire [ROUND_W-1:0] round_e7 = (mu_e7_clamped == 5'd0) ? {ROUND_W{1'b0}} :
                                ({{(ROUND_W - 1) {1'b0}}, 1'b1} << (mu_e7_clamped - 5'd1));
  wire signed [SUM_W-1:0] round_ext_e7 = {{(SUM_W - ROUND_W) {1'b0}}, round_e7};

  // The offset of a filter is the rounding constant plus the midpoint part of
  // its gradients. One copy per filter bounds its fan-out to the 15 gradients
  // of that filter, and keep stops synthesis merging the copies.
  wire [FILTERS*2*SUM_W-1:0] offset_e8;

  genvar fv;

  generate
    for (fv = 0; fv < FILTERS; fv = fv + 1) begin : g_offset
      localparam OUT_POL = fv / 2;

      wire signed [SUM_W-1:0] mid_re = {{(SUM_W - ERR_SUM_W) {err_diff_e7_reg[OUT_POL][ERR_SUM_W-1]}},
                                        err_diff_e7_reg[OUT_POL]} <<< (SHIFT - 1);
      wire signed [SUM_W-1:0] mid_im = {{(SUM_W - ERR_SUM_W) {err_sum_e7_reg[OUT_POL][ERR_SUM_W-1]}},
                                        err_sum_e7_reg[OUT_POL]} <<< (SHIFT - 1);

      reg [2*SUM_W-1:0] offset_reg;

      (* keep *)
      always @(posedge clk) begin
        if (tick) offset_reg <= {round_ext_e7 + mid_im, round_ext_e7 + mid_re};
      end

      assign offset_e8[fv*2*SUM_W+:2*SUM_W] = offset_reg;
    end
  endgenerate

  // gradients
  wire [2*SUM_W-1:0] grad[0:NT-1];

  genvar tv;

  generate
    for (tv = 0; tv < NT; tv = tv + 1) begin : g_tap
      localparam F = tv / TAPS;
      localparam J = tv % TAPS;
      localparam OUT_POL = F / 2;
      localparam IN_POL = F % 2;

      wire [  G*24-1:0] err_slots;
      wire [G*2*WW-1:0] sample_slots;

      for (gv = 0; gv < G; gv = gv + 1) begin : g_slot
        assign err_slots[gv*24+:24] = err_e6[(2*gv+OUT_POL)*24+:24];
        assign sample_slots[gv*2*WW+:2*WW] = win_e6[gv*SLOT_BITS+IN_POL*WIN_BITS+2*J*WW+:2*WW];
      end

      dsc_adapt_grad #(
          .G    (G),
          .SUM_W(SUM_W)
      ) u_grad (
          .clk     (clk),
          .tick    (tick),
          .s_err   (err_slots),
          .s_sample(sample_slots),
          .s_offset(offset_e8[F*2*SUM_W+:2*SUM_W]),
          .m_grad  (grad[tv])
      );
    end
  endgenerate

  // update stage
  wire [1:0] upd_mode = side_reg[8][1:0];
  wire [4:0] upd_mu = side_reg[8][6:2];
  wire [4:0] upd_mu_clamped = (upd_mu > 5'd25) ? 5'd25 : upd_mu;
  wire [15:0] upd_threshold = side_reg[8][22:7];
  wire [7:0] upd_period = side_reg[8][30:23];
  wire [4:0] upd_leak = side_reg[8][35:31];
  wire [4:0] upd_leak_half = (upd_leak > 5'd24) ? 5'd23 : (upd_leak == 5'd0) ? 5'd0 : upd_leak - 5'd1;

  reg [HOLD_W-1:0] holdoff_reg;
  reg [11:0] check_count_reg;
  wire [26:0] metric;

  wire upd_valid = side_valid_reg[8] && (holdoff_reg == {HOLD_W{1'b0}});
  wire upd_adapt = upd_valid && (upd_mode != MODE_HOLD);
  wire [11:0] check_last = {1'b0, upd_period, 3'd0} + {3'd0, upd_period, 1'b0} - 12'd1;
  wire check = upd_valid && (upd_period != 8'd0) && (check_count_reg >= check_last);
  wire reseed = tick && check && (upd_mode != MODE_HOLD) && (metric < {11'd0, upd_threshold});

  always @(posedge clk) begin
    if (rst) check_count_reg <= 12'd0;
    else if (tick && upd_valid) begin
      if (upd_period == 8'd0 || check) check_count_reg <= 12'd0;
      else check_count_reg <= check_count_reg + 12'd1;
    end
  end

  always @(posedge clk) begin
    if (rst) holdoff_reg <= {HOLD_W{1'b0}};
    else if (reseed) holdoff_reg <= HOLDOFF[HOLD_W-1:0];
    else if (tick && holdoff_reg != {HOLD_W{1'b0}}) holdoff_reg <= holdoff_reg - 1'b1;
  end

  always @(posedge clk) begin
    if (rst) force_cma_reg <= 1'b0;
    else if (reseed) force_cma_reg <= 1'b1;
    else if (tick && line_valid && line_loaded) force_cma_reg <= 1'b0;
  end

  // tap commands, held until the next tick
  reg         busy_reg;
  reg  [ 2:0] op_reg;
  reg  [ 5:0] op_addr_reg;
  reg  [47:0] op_data_reg;

  wire        accept = !busy_reg && tap_cmd_valid && (tap_cmd != 3'd0);

  always @(posedge clk) begin
    if (rst) busy_reg <= 1'b0;
    else if (busy_reg && tick) busy_reg <= 1'b0;
    else if (accept) busy_reg <= 1'b1;
  end

  always @(posedge clk) begin
    if (accept) begin
      op_reg      <= tap_cmd[2] ? OP_INIT : tap_cmd[1] ? OP_SNAP : OP_WRITE;
      op_addr_reg <= tap_addr;
      op_data_reg <= tap_wdata;
    end
  end

  wire exec = tick && busy_reg;
  wire exec_write = exec && op_reg == OP_WRITE;
  wire exec_snap = exec && op_reg == OP_SNAP;
  wire exec_init = exec && op_reg == OP_INIT;

  // tap bank
  reg signed [BW-1:0] bank_re_reg[0:NT-1];
  reg signed [BW-1:0] bank_im_reg[0:NT-1];
  reg signed [BW-1:0] bank_re_next[0:NT-1];
  reg signed [BW-1:0] bank_im_next[0:NT-1];
  reg signed [BW-1:0] seed_re[0:NT-1];
  reg signed [BW-1:0] seed_im[0:NT-1];
  reg signed [SUM_W-1:0] step_re;
  reg signed [SUM_W-1:0] step_im;
  reg signed [SUM_W-1:0] sum_re;
  reg signed [SUM_W-1:0] sum_im;
  reg signed [BW-1:0] half_re;
  reg signed [BW-1:0] half_im;

  // centre spike in the real parts of xx and yy
  function signed [BW-1:0] start_re;
    input integer index;
    begin
      if (index == CENTRE || index == 3 * TAPS + CENTRE) start_re = UNIT;
      else start_re = {BW{1'b0}};
    end
  endfunction

  function [TW-1:0] start_tap;
    input integer index;
    begin
      if (index == CENTRE || index == 3 * TAPS + CENTRE) start_tap = UNIT_TAP;
      else start_tap = {TW{1'b0}};
    end
  endfunction

  // With h = B >> (L - 1), the leak (B + 2^(L-1)) >> L is (h >> 1) + h[0], so
  // B minus it is B + ~(h >> 1) + ~h[0]: one shifter, one operand and a carry.
  // L = 0 gives B + ~0 + 1.
  function signed [SUM_W-1:0] leak_term;
    input signed [BW-1:0] half;
    begin
      if (upd_leak == 5'd0) leak_term = {SUM_W{1'b1}};
      else leak_term = {{(SUM_W - BW + 1) {~half[BW-1]}}, ~half[BW-1:1]};
    end
  endfunction

  function leak_carry;
    input half_low;
    begin
      leak_carry = (upd_leak == 5'd0) | ~half_low;
    end
  endfunction

  function signed [BW-1:0] negate;
    input signed [BW-1:0] value;
    begin
      negate = (value == BANK_MIN) ? BANK_MAX : -value;
    end
  endfunction

  function signed [BW-1:0] clamp;
    input signed [SUM_W-1:0] value;
    begin
      if (value > SUM_MAX) clamp = BANK_MAX;
      else if (value < SUM_MIN) clamp = BANK_MIN;
      else clamp = value[BW-1:0];
    end
  endfunction

  // y taps of the orthogonal seed, from the x taps reversed
  always @* begin : seed_loop
    integer i;
    for (i = 0; i < 2 * TAPS; i = i + 1) begin
      seed_re[i] = bank_re_reg[i];
      seed_im[i] = bank_im_reg[i];
    end
    for (i = 0; i < TAPS; i = i + 1) begin
      seed_re[2*TAPS+i] = negate(bank_re_reg[2*TAPS-1-i]);
      seed_im[2*TAPS+i] = bank_im_reg[2*TAPS-1-i];
      seed_re[3*TAPS+i] = bank_re_reg[TAPS-1-i];
      seed_im[3*TAPS+i] = negate(bank_im_reg[TAPS-1-i]);
    end
  end

  always @* begin : bank_next_loop
    integer i;
    for (i = 0; i < NT; i = i + 1) begin
      step_re = $signed(grad[i][SUM_W-1:0]) >>> upd_mu_clamped;
      step_im = $signed(grad[i][2*SUM_W-1:SUM_W]) >>> upd_mu_clamped;
      half_re = bank_re_reg[i] >>> upd_leak_half;
      half_im = bank_im_reg[i] >>> upd_leak_half;
      sum_re = {{(SUM_W - BW) {bank_re_reg[i][BW-1]}}, bank_re_reg[i]} + step_re +
          leak_term(half_re) + {{(SUM_W - 1) {1'b0}}, leak_carry(half_re[0])};
      sum_im = {{(SUM_W - BW) {bank_im_reg[i][BW-1]}}, bank_im_reg[i]} + step_im +
          leak_term(half_im) + {{(SUM_W - 1) {1'b0}}, leak_carry(half_im[0])};

      bank_re_next[i] = bank_re_reg[i];
      bank_im_next[i] = bank_im_reg[i];
      if (reseed) begin
        bank_re_next[i] = seed_re[i];
        bank_im_next[i] = seed_im[i];
      end else if (upd_adapt) begin
        bank_re_next[i] = clamp(sum_re);
        bank_im_next[i] = clamp(sum_im);
      end
      if (exec_write && op_addr_reg == i[5:0]) begin
        bank_re_next[i] = op_data_reg[BW-1:0];
        bank_im_next[i] = op_data_reg[2*BW-1:BW];
      end
      if (exec_init) begin
        bank_re_next[i] = start_re(i);
        bank_im_next[i] = {BW{1'b0}};
      end
    end
  end

  always @(posedge clk) begin : bank_loop
    integer i;
    if (rst) begin
      for (i = 0; i < NT; i = i + 1) begin
        bank_re_reg[i] <= start_re(i);
        bank_im_reg[i] <= {BW{1'b0}};
      end
    end else if (tick) begin
      for (i = 0; i < NT; i = i + 1) begin
        bank_re_reg[i] <= bank_re_next[i];
        bank_im_reg[i] <= bank_im_next[i];
      end
    end
  end

  // taps to the mimo and to the singularity check
  reg [2*NT*TW-1:0] tap_reg;
  reg [2*NT*TW-1:0] tap_now;

  always @* begin : tap_now_loop
    integer i;
    for (i = 0; i < NT; i = i + 1) begin
      tap_now[2*i*TW+:TW]     = bank_re_reg[i][BW-1-:TW];
      tap_now[(2*i+1)*TW+:TW] = bank_im_reg[i][BW-1-:TW];
    end
  end

  always @(posedge clk) begin : tap_loop
    integer i;
    if (rst) begin
      for (i = 0; i < NT; i = i + 1) begin
        tap_reg[2*i*TW+:TW]     <= start_tap(i);
        tap_reg[(2*i+1)*TW+:TW] <= {TW{1'b0}};
      end
    end else if (tick) tap_reg <= tap_now;
  end

  assign m_tap = tap_reg;

  dsc_adapt_sing u_sing (
      .clk     (clk),
      .tick    (tick),
      .s_tap   (tap_now),
      .m_metric(metric)
  );

  // snapshot and its read port
  reg [2*BW-1:0] snap_reg[0:NT-1];

  always @(posedge clk) begin : snap_loop
    integer i;
    if (rst) begin
      for (i = 0; i < NT; i = i + 1) snap_reg[i] <= {2 * BW{1'b0}};
    end else if (exec_snap) begin
      for (i = 0; i < NT; i = i + 1) snap_reg[i] <= {bank_im_reg[i], bank_re_reg[i]};
    end
  end

  // the read select is combinational because the register file samples it in the setup cycle
  assign tap_rdata = (tap_addr < NT_ADDR) ? snap_reg[tap_addr] : 48'd0;
  assign tap_busy  = busy_reg;

  // status and event
  reg [ 1:0] status_mode_reg;
  reg [15:0] reinit_count_reg;
  reg [26:0] metric_status_reg;
  reg        event_reg;

  always @(posedge clk) begin
    if (rst) begin
      status_mode_reg   <= MODE_HOLD;
      reinit_count_reg  <= 16'd0;
      metric_status_reg <= 27'd0;
    end else if (tick) begin
      if (upd_valid) status_mode_reg <= upd_mode;
      if (reseed) reinit_count_reg <= reinit_count_reg + 16'd1;
      if (check) metric_status_reg <= metric;
    end
  end

  always @(posedge clk) begin
    if (rst) event_reg <= 1'b0;
    else event_reg <= reseed;
  end

  assign stat_eq = {
    5'd0,
    metric_status_reg,
    16'd0,
    reinit_count_reg,
    28'd0,
    busy_reg | accept,
    force_cma_reg,
    status_mode_reg
  };
  assign evt_eq_reinit = event_reg;

endmodule
