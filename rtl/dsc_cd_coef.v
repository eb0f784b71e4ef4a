`include "dsc_defs.vh"

module dsc_cd_coef #(
    parameter P = 160,
    parameter N = 2048
) (
    input                     clk,
    input                     rst,
    input                     tick,
    // only the field bits are read, the rest of each register is reserved
    /* verilator lint_off UNUSEDSIGNAL */
    input  [            31:0] cfg_cd_value,
    input  [            31:0] cfg_cd_scale,
    input  [            31:0] cfg_cd_delta,
    /* verilator lint_on UNUSEDSIGNAL */
    input                     s_load,
    input  [`DSC_EPOCH_W-1:0] s_load_epoch,
    input                     s_start,
    input                     s_req_valid,
    input  [             2:0] s_req_row,
    input  [`DSC_EPOCH_W-1:0] s_req_epoch,
    output                    m_valid,
    output [             2:0] m_row,
    output [`DSC_EPOCH_W-1:0] m_epoch,
    output [  2*(N/8)*12-1:0] m_coef
);

  // shared size header, not every size is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "dsc_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CW = 12;
  localparam HALF = N / 16;
  localparam UNITS = ROW / 8;
  localparam LEVELS = $clog2(UNITS);
  localparam STAGES = 8 + LEVELS;
  localparam [31:0] HALF_WORD = HALF;

  // holding register, loaded continuously in reset as epoch 0
  reg [            17:0] hold_value_reg;
  reg [            31:0] hold_scale_reg;
  reg [            11:0] hold_delta_reg;
  reg [`DSC_EPOCH_W-1:0] hold_epoch_reg;
  reg                    pending_reg;

  always @(posedge clk) begin
    if (rst) begin
      hold_value_reg <= cfg_cd_value[17:0];
      hold_scale_reg <= cfg_cd_scale;
      hold_delta_reg <= cfg_cd_delta[11:0];
      hold_epoch_reg <= {`DSC_EPOCH_W{1'b0}};
      pending_reg    <= 1'b1;
    end else if (tick) begin
      if (s_load) begin
        hold_value_reg <= cfg_cd_value[17:0];
        hold_scale_reg <= cfg_cd_scale;
        hold_delta_reg <= cfg_cd_delta[11:0];
        hold_epoch_reg <= s_load_epoch;
        pending_reg    <= 1'b1;
      end else if (s_start) begin
        pending_reg <= 1'b0;
      end
    end
  end

  wire start = tick & s_start & pending_reg & ~s_load;

  // stage_reg[k] is set during tick S+1+k of a preparation started on tick S
  reg [STAGES-1:0] stage_reg;

  always @(posedge clk) begin
    if (rst) stage_reg <= {STAGES{1'b0}};
    else if (tick) stage_reg <= {stage_reg[STAGES-2:0], start};
  end

  // S: partial products of value times scale, lowest m
  reg signed  [            29:0] beta_pp0_reg;
  reg signed  [            29:0] beta_pp1_reg;
  reg signed  [            28:0] beta_pp2_reg;
  reg signed  [            10:0] ms_reg;
  reg         [             2:0] dl_reg;
  reg         [`DSC_EPOCH_W-1:0] epoch_reg;

  wire signed [            17:0] value = hold_value_reg;
  wire signed [             8:0] delta_high = hold_delta_reg[11:3];

  always @(posedge clk) begin
    if (start) begin
      beta_pp0_reg <= value * $signed({1'b0, hold_scale_reg[10:0]});
      beta_pp1_reg <= value * $signed({1'b0, hold_scale_reg[21:11]});
      beta_pp2_reg <= value * $signed({1'b0, hold_scale_reg[31:22]});
      ms_reg       <= -$signed(HALF_WORD[10:0]) - {{2{delta_high[8]}}, delta_high};
      dl_reg       <= hold_delta_reg[2:0];
      epoch_reg    <= hold_epoch_reg;
    end
  end

  // S+1: value times scale as a low part below 2^-30 turn and a high part
  reg [2:0] beta_low_reg;
  reg [29:0] beta_high_reg;
  reg signed [10:0] ms1_reg;
  reg [19:0] ms_square_reg;
  reg [2:0] dl1_reg;
  reg [`DSC_EPOCH_W-1:0] epoch1_reg;

  wire [19:0] ms_square = ms_reg * ms_reg;

  // below 2^-30 turn only the carry and two bits are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [22:0] beta_low = {1'b0, beta_pp0_reg[21:0]} + {1'b0, beta_pp1_reg[10:0], 11'd0};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [29:0] beta_high = {{22{beta_pp0_reg[29]}}, beta_pp0_reg[29:22]}
                        + {{11{beta_pp1_reg[29]}}, beta_pp1_reg[29:11]}
                        + {beta_pp2_reg[28], beta_pp2_reg};

  always @(posedge clk) begin
    if (tick & stage_reg[0]) begin
      beta_low_reg  <= beta_low[22:20];
      beta_high_reg <= beta_high;
      ms1_reg       <= ms_reg;
      ms_square_reg <= ms_square;
      dl1_reg       <= dl_reg;
      epoch1_reg    <= epoch_reg;
    end
  end

  // S+2: beta with 32 fraction bits; the bits below 2^-32 turn only carry into it
  reg [31:0] beta_reg;
  reg signed [10:0] ms2_reg;
  reg [19:0] ms_square2_reg;
  reg [2:0] dl2_reg;
  reg [`DSC_EPOCH_W-1:0] epoch2_reg;

  always @(posedge clk) begin
    if (tick & stage_reg[1]) begin
      beta_reg       <= {beta_high_reg + {29'd0, beta_low_reg[2]}, beta_low_reg[1:0]};
      ms2_reg        <= ms1_reg;
      ms_square2_reg <= ms_square_reg;
      dl2_reg        <= dl1_reg;
      epoch2_reg     <= epoch1_reg;
    end
  end

  // S+3: products of beta with ms and ms squared, modulo 2^32
  wire signed [            11:0] beta_lo = {1'b0, beta_reg[10:0]};
  wire signed [            11:0] beta_mid = {1'b0, beta_reg[21:11]};
  wire signed [            10:0] beta_hi = {1'b0, beta_reg[31:22]};

  reg signed  [            22:0] slope_pp0_reg;
  reg signed  [            22:0] slope_pp1_reg;
  reg signed  [            21:0] slope_pp2_reg;
  reg         [            20:0] base_pp00_reg;
  reg         [            20:0] base_pp01_reg;
  reg         [            20:0] base_pp10_reg;
  reg         [            20:0] base_pp11_reg;
  reg         [            19:0] base_pp20_reg;
  reg         [            31:0] beta3_reg;
  reg         [             2:0] dl3_reg;
  reg         [`DSC_EPOCH_W-1:0] epoch3_reg;

  always @(posedge clk) begin
    if (tick & stage_reg[2]) begin
      slope_pp0_reg <= beta_lo * ms2_reg;
      slope_pp1_reg <= beta_mid * ms2_reg;
      slope_pp2_reg <= beta_hi * ms2_reg;
      base_pp00_reg <= beta_reg[10:0] * ms_square2_reg[9:0];
      base_pp01_reg <= beta_reg[10:0] * ms_square2_reg[19:10];
      base_pp10_reg <= beta_reg[21:11] * ms_square2_reg[9:0];
      base_pp11_reg <= beta_reg[21:11] * ms_square2_reg[19:10];
      base_pp20_reg <= beta_reg[31:22] * ms_square2_reg[9:0];
      beta3_reg     <= beta_reg;
      dl3_reg       <= dl2_reg;
      epoch3_reg    <= epoch2_reg;
    end
  end

  wire [31:0] slope_seed = ({{9{slope_pp0_reg[22]}}, slope_pp0_reg}
                          + ({{9{slope_pp1_reg[22]}}, slope_pp1_reg} << 11)
                          + ({{10{slope_pp2_reg[21]}}, slope_pp2_reg} << 22)) << 4;

  wire [31:0] base_seed = ({11'd0, base_pp00_reg}
                         + ({11'd0, base_pp01_reg} << 10)
                         + ({11'd0, base_pp10_reg} << 11)
                         + ({11'd0, base_pp11_reg} << 21)
                         + ({12'd0, base_pp20_reg} << 22)) << 6;

  // S+4: seed unit 0, set header; coefficient sets
  // set 0 answers by default, so only the ready bit of set 1 enters the select
  /* verilator lint_off UNUSEDSIGNAL */
  reg [1:0] set_ready_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [2:0] set_dl_reg[0:1];
  reg [31:0] set_beta_reg[0:1];
  reg [`DSC_EPOCH_W-1:0] set_epoch_reg[0:1];
  reg next_set_reg;
  reg write_set_reg;
  reg [31:0] unit_beta_reg;

  wire seed = tick & stage_reg[3];
  wire done = tick & stage_reg[STAGES-1];

  always @(posedge clk) begin
    if (rst) begin
      set_ready_reg <= 2'b00;
      next_set_reg  <= 1'b0;
      write_set_reg <= 1'b0;
    end else begin
      if (seed) begin
        set_ready_reg[next_set_reg] <= 1'b0;
        next_set_reg                <= ~next_set_reg;
        write_set_reg               <= next_set_reg;
      end
      if (done) set_ready_reg[write_set_reg] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (seed) begin
      set_dl_reg[next_set_reg]    <= dl3_reg;
      set_beta_reg[next_set_reg]  <= beta3_reg;
      set_epoch_reg[next_set_reg] <= epoch3_reg;
      unit_beta_reg               <= beta3_reg;
    end
  end

  // seed units: unit g walks lanes 8g to 8g+7 in ascending m, two per tick
  reg [UNITS*32-1:0] unit_base_reg;
  reg [UNITS*32-1:0] unit_slope_reg;

  wire stepping = |stage_reg[STAGES-1:STAGES-4];

  genvar g;
  generate
    for (g = 0; g < UNITS; g = g + 1) begin : g_unit
      localparam LEVEL = (g == 0) ? 0 : $clog2(g + 1) - 1;
      localparam PARENT = (g == 0) ? 0 : g - (1 << LEVEL);

      wire [31:0] base = unit_base_reg[g*32+:32];
      wire [31:0] slope = unit_slope_reg[g*32+:32];

      if (g == 0) begin : g_root
        always @(posedge clk) begin
          if (seed) begin
            unit_base_reg[31:0]  <= base_seed;
            unit_slope_reg[31:0] <= slope_seed;
          end else if (tick & stepping) begin
            unit_base_reg[31:0]  <= base + (slope << 4) + (unit_beta_reg << 8);
            unit_slope_reg[31:0] <= slope + (unit_beta_reg << 5);
          end
        end
      end else begin : g_child
        wire [31:0] parent_base = unit_base_reg[PARENT*32+:32];
        wire [31:0] parent_slope = unit_slope_reg[PARENT*32+:32];

        always @(posedge clk) begin
          if (tick & stage_reg[4+LEVEL]) begin
            unit_base_reg[g*32+:32]  <= parent_base + (parent_slope << (6 + LEVEL))
                                      + (unit_beta_reg << (12 + 2 * LEVEL));
            unit_slope_reg[g*32+:32] <= parent_slope + (unit_beta_reg << (7 + LEVEL));
          end else if (tick & stepping) begin
            unit_base_reg[g*32+:32]  <= base + (slope << 4) + (unit_beta_reg << 8);
            unit_slope_reg[g*32+:32] <= slope + (unit_beta_reg << 5);
          end
        end
      end
    end
  endgenerate

  // C0: set select and row offset
  wire                           sel = set_ready_reg[1] & (set_epoch_reg[1] == s_req_epoch);
  wire        [             2:0] sel_dl = set_dl_reg[sel];
  wire signed [             3:0] offset = $signed({1'b0, s_req_row}) - $signed({1'b0, sel_dl});

  reg                            c0_valid_reg;
  reg         [             2:0] c0_row_reg;
  reg         [`DSC_EPOCH_W-1:0] c0_epoch_reg;
  reg                            c0_sel_reg;
  reg signed  [             3:0] c0_offset_reg;
  reg         [             5:0] c0_offset_square_reg;

  always @(posedge clk) begin
    if (rst) c0_valid_reg <= 1'b0;
    else if (tick) c0_valid_reg <= s_req_valid;
  end

  always @(posedge clk) begin
    if (tick & s_req_valid) begin
      c0_row_reg           <= s_req_row;
      c0_epoch_reg         <= s_req_epoch;
      c0_sel_reg           <= sel;
      c0_offset_reg        <= offset;
      c0_offset_square_reg <= offset * offset;
    end
  end

  // C1: row term
  // the row term keeps bits 31:16 of the phase
  /* verilator lint_off UNUSEDSIGNAL */
  wire [            37:0] row_product = set_beta_reg[c0_sel_reg] * c0_offset_square_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  reg                     c1_valid_reg;
  reg  [             2:0] c1_row_reg;
  reg  [`DSC_EPOCH_W-1:0] c1_epoch_reg;
  reg                     c1_sel_reg;
  reg  [            15:0] c1_row_term_reg;

  always @(posedge clk) begin
    if (rst) c1_valid_reg <= 1'b0;
    else if (tick) c1_valid_reg <= c0_valid_reg;
  end

  always @(posedge clk) begin
    if (tick & c0_valid_reg) begin
      c1_row_reg      <= c0_row_reg;
      c1_epoch_reg    <= c0_epoch_reg;
      c1_sel_reg      <= c0_sel_reg;
      c1_row_term_reg <= row_product[31:16];
    end
  end

  // C2: row and epoch
  reg                    c2_valid_reg;
  reg [             2:0] c2_row_reg;
  reg [`DSC_EPOCH_W-1:0] c2_epoch_reg;

  always @(posedge clk) begin
    if (rst) c2_valid_reg <= 1'b0;
    else if (tick) c2_valid_reg <= c1_valid_reg;
  end

  always @(posedge clk) begin
    if (tick & c1_valid_reg) begin
      c2_row_reg   <= c1_row_reg;
      c2_epoch_reg <= c1_epoch_reg;
    end
  end

  // C3: output sideband
  reg                    m_valid_reg;
  reg [             2:0] m_row_reg;
  reg [`DSC_EPOCH_W-1:0] m_epoch_reg;

  always @(posedge clk) begin
    if (rst) m_valid_reg <= 1'b0;
    else if (tick) m_valid_reg <= c2_valid_reg;
  end

  always @(posedge clk) begin
    if (tick & c2_valid_reg) begin
      m_row_reg   <= c2_row_reg;
      m_epoch_reg <= c2_epoch_reg;
    end
  end

  // lanes, lane k holds ascending index j = (k + N/16) mod ROW
  genvar k;
  generate
    for (k = 0; k < ROW; k = k + 1) begin : g_lane
      localparam J = (k + HALF) % ROW;
      localparam UNIT = J / 8;
      localparam STEP = (J % 8) / 2;

      wire [31:0] base = unit_base_reg[UNIT*32+:32];
      wire [31:0] slope = unit_slope_reg[UNIT*32+:32];
      // sets keep the upper 16 bits of each phase term
      /* verilator lint_off UNUSEDSIGNAL */
      wire [31:0] lane_base;
      wire [31:0] lane_slope;
      /* verilator lint_on UNUSEDSIGNAL */

      if (J % 2 == 0) begin : g_even
        assign lane_base  = base;
        assign lane_slope = slope;
      end else begin : g_odd
        assign lane_base  = base + (slope << 3) + (unit_beta_reg << 6);
        assign lane_slope = slope + (unit_beta_reg << 4);
      end

      dsc_cd_coef_lane #(
          .CW(CW)
      ) u_lane (
          .clk          (clk),
          .tick         (tick),
          .s_write      (stage_reg[STAGES-4+STEP]),
          .s_write_set  (write_set_reg),
          .s_base       (lane_base[31:16]),
          .s_slope      (lane_slope[31:16]),
          .s_cross_valid(c0_valid_reg),
          .s_cross_set  (c0_sel_reg),
          .s_offset     (c0_offset_reg),
          .s_phase_valid(c1_valid_reg),
          .s_phase_set  (c1_sel_reg),
          .s_row_term   (c1_row_term_reg),
          .s_table_valid(c2_valid_reg),
          .m_coef       (m_coef[2*k*CW+:2*CW])
      );
    end
  endgenerate

  assign m_valid = m_valid_reg;
  assign m_row   = m_row_reg;
  assign m_epoch = m_epoch_reg;

endmodule
