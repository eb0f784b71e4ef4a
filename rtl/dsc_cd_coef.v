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
    output [  2*(N/8)*10-1:0] m_coef
);

  // shared size header, not every size is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "dsc_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CW = 10;
  localparam HALF = N / 16;
  localparam UNITS = ROW / 8;
  localparam LEVELS = $clog2(UNITS);
  localparam STAGES = 8 + LEVELS;
  localparam [31:0] HALF_WORD = HALF;
  localparam EPOCH_W = `DSC_EPOCH_W;
  localparam ANSWER = 5;

  // band of the matched filter, the lanes read the table itself
  /* verilator lint_off UNUSEDPARAM */
  `include "dsc_cd_rrc_table.vh"
  /* verilator lint_on UNUSEDPARAM */

  // lane classes by the reach of the roll-off band while |delta| <= 3N/64
  localparam DELTA_MAX = 3 * N / 64;
  localparam CLASS_INNER = 0;
  localparam CLASS_EDGE = 1;
  localparam CLASS_OUTER = 2;

  // bin is the centred index at k1 = 0 of a lane, which holds bins bin to bin + 7
  function integer lane_class;
    input integer bin;
    integer nearest;
    integer farthest;
    begin
      nearest  = (bin < 0) ? -bin - 7 : bin;
      farthest = (bin < 0) ? -bin : bin + 7;
      if (farthest < RRC_BS - DELTA_MAX) lane_class = CLASS_INNER;
      else if (nearest > RRC_BE + DELTA_MAX) lane_class = CLASS_OUTER;
      else lane_class = CLASS_EDGE;
    end
  endfunction

  // a seed unit whose lanes are all outer only seeds other units
  function integer unit_steps;
    input integer unit;
    integer j;
    begin
      unit_steps = 0;
      for (j = 8 * unit; j < 8 * unit + 8; j = j + 1) begin
        if (lane_class(8 * (j - HALF)) != CLASS_OUTER) unit_steps = 1;
      end
    end
  endfunction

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
  reg         [            11:0] delta_reg;
  reg         [`DSC_EPOCH_W-1:0] epoch_reg;

  wire signed [            17:0] value = hold_value_reg;
  wire signed [             8:0] delta_high = hold_delta_reg[11:3];

  always @(posedge clk) begin
    if (start) begin
      beta_pp0_reg <= value * $signed({1'b0, hold_scale_reg[10:0]});
      beta_pp1_reg <= value * $signed({1'b0, hold_scale_reg[21:11]});
      beta_pp2_reg <= value * $signed({1'b0, hold_scale_reg[31:22]});
      ms_reg       <= -$signed(HALF_WORD[10:0]) - {{2{delta_high[8]}}, delta_high};
      delta_reg    <= hold_delta_reg;
      epoch_reg    <= hold_epoch_reg;
    end
  end

  // S+1: value times scale as a low part below 2^-30 turn and a high part
  reg [2:0] beta_low_reg;
  reg [29:0] beta_high_reg;
  reg signed [10:0] ms1_reg;
  reg [19:0] ms_square_reg;
  reg [11:0] delta1_reg;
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
      delta1_reg    <= delta_reg;
      epoch1_reg    <= epoch_reg;
    end
  end

  // S+2: beta with 32 fraction bits; the bits below 2^-32 turn only carry into it
  reg [31:0] beta_reg;
  reg signed [10:0] ms2_reg;
  reg [19:0] ms_square2_reg;
  reg [11:0] delta2_reg;
  reg [`DSC_EPOCH_W-1:0] epoch2_reg;

  always @(posedge clk) begin
    if (tick & stage_reg[1]) begin
      beta_reg       <= {beta_high_reg + {29'd0, beta_low_reg[2]}, beta_low_reg[1:0]};
      ms2_reg        <= ms1_reg;
      ms_square2_reg <= ms_square_reg;
      delta2_reg     <= delta1_reg;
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
  reg         [            11:0] delta3_reg;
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
      delta3_reg    <= delta2_reg;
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
  reg [11:0] set_delta_reg[0:1];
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
      set_delta_reg[next_set_reg] <= delta3_reg;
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
      localparam STEPS = unit_steps(g);

      wire [31:0] base = unit_base_reg[g*32+:32];
      wire [31:0] slope = unit_slope_reg[g*32+:32];
      wire [31:0] parent_base = unit_base_reg[PARENT*32+:32];
      wire [31:0] parent_slope = unit_slope_reg[PARENT*32+:32];

      // unit 0 takes the seed, unit g > 0 the values 8g lanes past its parent
      wire load = (g == 0) ? seed : tick & stage_reg[4+LEVEL];
      wire [31:0] load_base = (g == 0) ? base_seed
                            : parent_base + (parent_slope << (6 + LEVEL)) + (unit_beta_reg << (12 + 2 * LEVEL));
      wire [31:0] load_slope = (g == 0) ? slope_seed : parent_slope + (unit_beta_reg << (7 + LEVEL));

      always @(posedge clk) begin
        if (load) begin
          unit_base_reg[g*32+:32]  <= load_base;
          unit_slope_reg[g*32+:32] <= load_slope;
        end else if (tick & stepping & (STEPS != 0)) begin
          unit_base_reg[g*32+:32]  <= base + (slope << 4) + (unit_beta_reg << 8);
          unit_slope_reg[g*32+:32] <= slope + (unit_beta_reg << 5);
        end
      end
    end
  endgenerate

  // request pipeline, stage s holds the request of tick t after tick t + s
  wire                             sel = set_ready_reg[1] & (set_epoch_reg[1] == s_req_epoch);
  wire        [               2:0] sel_dl = set_delta_reg[sel][2:0];
  wire signed [               3:0] offset = $signed({1'b0, s_req_row}) - $signed({1'b0, sel_dl});

  reg         [        ANSWER-1:0] req_valid_reg;
  reg         [      ANSWER*3-1:0] req_row_reg;
  reg         [ANSWER*EPOCH_W-1:0] req_epoch_reg;
  reg         [               2:0] req_sel_reg;
  reg         [               7:0] req_offset_reg;
  reg         [               5:0] req_offset_square_reg;
  reg         [              27:0] req_row_term_reg;
  reg         [              12:0] req_shift_reg;

  always @(posedge clk) begin
    if (rst) req_valid_reg <= {ANSWER{1'b0}};
    else if (tick) req_valid_reg <= {req_valid_reg[ANSWER-2:0], s_req_valid};
  end

  // C0: row and epoch
  always @(posedge clk) begin
    if (rst) begin
      req_row_reg[2:0]           <= 3'd0;
      req_epoch_reg[EPOCH_W-1:0] <= {EPOCH_W{1'b0}};
    end else if (tick & s_req_valid) begin
      req_row_reg[2:0]           <= s_req_row;
      req_epoch_reg[EPOCH_W-1:0] <= s_req_epoch;
    end
  end

  // C0: set select and row offset
  always @(posedge clk) begin
    if (tick & s_req_valid) begin
      req_sel_reg[0]        <= sel;
      req_offset_reg[3:0]   <= offset;
      req_offset_square_reg <= offset * offset;
    end
  end

  genvar s;
  generate
    for (s = 1; s < ANSWER; s = s + 1) begin : g_stage
      always @(posedge clk) begin
        if (rst) begin
          req_row_reg[s*3+:3]               <= 3'd0;
          req_epoch_reg[s*EPOCH_W+:EPOCH_W] <= {EPOCH_W{1'b0}};
        end else if (tick & req_valid_reg[s-1]) begin
          req_row_reg[s*3+:3]               <= req_row_reg[(s-1)*3+:3];
          req_epoch_reg[s*EPOCH_W+:EPOCH_W] <= req_epoch_reg[(s-1)*EPOCH_W+:EPOCH_W];
        end
      end
    end
  endgenerate

  // C1: row term
  // the row term keeps bits 31:18 of the phase
  /* verilator lint_off UNUSEDSIGNAL */
  wire [37:0] row_product = set_beta_reg[req_sel_reg[0]] * req_offset_square_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (tick & req_valid_reg[0]) begin
      req_sel_reg[1]         <= req_sel_reg[0];
      req_offset_reg[7:4]    <= req_offset_reg[3:0];
      req_row_term_reg[13:0] <= row_product[31:18];
    end
  end

  // C2: bin shift k1 - delta of the magnitude, and copies for the inner lanes
  wire [11:0] shift_delta = set_delta_reg[req_sel_reg[1]];
  wire [12:0] shift = {10'd0, req_row_reg[5:3]} - {shift_delta[11], shift_delta};

  always @(posedge clk) begin
    if (tick & req_valid_reg[1]) begin
      req_sel_reg[2]          <= req_sel_reg[1];
      req_row_term_reg[27:14] <= req_row_term_reg[13:0];
      req_shift_reg           <= shift;
    end
  end

  // lanes, lane k holds ascending index j = (k + N/16) mod ROW and bins 8(j - N/16) + k1
  genvar k;
  generate
    for (k = 0; k < ROW; k = k + 1) begin : g_lane
      localparam J = (k + HALF) % ROW;
      localparam UNIT = J / 8;
      localparam STEP = (J % 8) / 2;
      localparam BIN = 8 * (J - HALF);

      if (lane_class(BIN) == CLASS_OUTER) begin : g_outer
        assign m_coef[2*k*CW+:2*CW] = {2 * CW{1'b0}};
      end else begin : g_phase
        localparam EDGE = lane_class(BIN) == CLASS_EDGE;
        // inner lanes run one stage later, so they need no second coefficient register
        localparam LATE = EDGE ? 0 : 1;

        wire [31:0] base = unit_base_reg[UNIT*32+:32];
        wire [31:0] slope = unit_slope_reg[UNIT*32+:32];
        // sets keep the upper 14 bits of each phase term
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
            .N   (N),
            .CW  (CW),
            .EDGE(EDGE),
            .BIN (BIN)
        ) u_lane (
            .clk          (clk),
            .tick         (tick),
            .s_write      (stage_reg[STAGES-4+STEP]),
            .s_write_set  (write_set_reg),
            .s_base       (lane_base[31:18]),
            .s_slope      (lane_slope[31:18]),
            .s_cross_valid(req_valid_reg[LATE]),
            .s_cross_set  (req_sel_reg[LATE]),
            .s_offset     (req_offset_reg[LATE*4+:4]),
            .s_phase_valid(req_valid_reg[1+LATE]),
            .s_phase_set  (req_sel_reg[1+LATE]),
            .s_row_term   (req_row_term_reg[LATE*14+:14]),
            .s_table_valid(req_valid_reg[2+LATE]),
            .s_shift      (req_shift_reg),
            .s_scale_valid(req_valid_reg[3]),
            .m_coef       (m_coef[2*k*CW+:2*CW])
        );
      end
    end
  endgenerate

  assign m_valid = req_valid_reg[ANSWER-1];
  assign m_row   = req_row_reg[(ANSWER-1)*3+:3];
  assign m_epoch = req_epoch_reg[(ANSWER-1)*EPOCH_W+:EPOCH_W];

endmodule
