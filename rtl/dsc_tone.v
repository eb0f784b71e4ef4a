`include "dsc_defs.vh"
`include "dsc_acq.vh"
`include "dsc_regs.vh"

module dsc_tone #(
    parameter P = 160,
    parameter N = 2048
) (
    input                              clk,
    input                              rst,
    input                              tick,
    input                              s_spec_valid,
    input  [                      2:0] s_spec_row,
    input  [         `DSC_EPOCH_W-1:0] s_spec_epoch,
    input  [2*(N/8)*(`DSC_FE_W+4)-1:0] s_spec_x,
    input  [2*(N/8)*(`DSC_FE_W+4)-1:0] s_spec_y,
    input                              s_fwd_valid,
    input  [                      2:0] s_fwd_row,
    // the forward epoch equals that of the multiplied row and is only checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  [         `DSC_EPOCH_W-1:0] s_fwd_epoch,
    /* verilator lint_on UNUSEDSIGNAL */
    input  [2*(N/8)*(`DSC_FE_W+4)-1:0] s_fwd_x,
    input  [2*(N/8)*(`DSC_FE_W+4)-1:0] s_fwd_y,
    input  [                     31:0] cfg_tone_ctrl,
    input  [                     31:0] cfg_cd_delta,
    output                             m_tone_valid,
    output [         `DSC_BLOCK_W-1:0] m_tone_block,
    output [         `DSC_EPOCH_W-1:0] m_tone_epoch,
    output [      `DSC_TONE_MAT_W-1:0] m_tone_narrow,
    output [      `DSC_TONE_MAT_W-1:0] m_tone_wide,
    output                             m_delta_valid,
    output [                     11:0] m_delta,
    output [                     19:0] m_delta_freq,
    output [                 32*2-1:0] stat_tone
);

  // shared size header, not every size is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "dsc_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SPEC_W = `DSC_FE_W + 4;
  localparam LANE_W = 2 * SPEC_W;
  localparam EPOCH_W = `DSC_EPOCH_W;
  localparam BLOCK_W = `DSC_BLOCK_W;
  localparam TONE_W = `DSC_TONE_W;
  localparam HALF = ROW / 2;
  localparam HALF_W = $clog2(HALF);
  localparam LANES = (ROW / 16 < 4) ? 4 : ROW / 16;
  localparam WIDTH_MAX = 4 * LANES - 8;
  localparam BASE_MAX = HALF - LANES;
  localparam PAIRS = LANES / 2;
  localparam A_W = 12;
  localparam PROD_W = 2 * A_W;
  localparam PAIR_W = PROD_W + 2;
  localparam PARTS = 8;
  localparam STAGES = 5;

  wire take = tick & s_spec_valid;

  // The field load of the reset runs on for three cycles after its end to
  // flush the preparation pipeline, so a reset of any length loads the fields.
  // The committed set cannot change that early, and no row is taken then.
  reg [2:0] reset_tail_reg;

  always @(posedge clk) begin
    if (rst) reset_tail_reg <= 3'b111;
    else reset_tail_reg <= {1'b0, reset_tail_reg[2:1]};
  end

  wire reset_load = rst | reset_tail_reg[0];
  wire prepare = tick | reset_load;

  // committed fields, prepared ahead of the load because they stay frozen
  // from the latch point until long after the block's first row
  // fields; the other bits of the words are reserved
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] ctrl_word = cfg_tone_ctrl;
  wire [31:0] delta_word = cfg_cd_delta;
  /* verilator lint_on UNUSEDSIGNAL */

  wire signed [15:0] cfg_delta = {{4{delta_word[11]}}, delta_word[11:0]};
  wire [5:0] cfg_wide_field = ctrl_word[`DSC_TONE_CTRL_WIDE];
  wire [5:0] cfg_narrow_field = ctrl_word[`DSC_TONE_CTRL_NARROW];
  wire [3:0] cfg_avg_field = ctrl_word[`DSC_TONE_CTRL_AVG];

  localparam [31:0] WIDTH_LIMIT_WORD = WIDTH_MAX;
  localparam [31:0] QUARTER_WORD = N / 4;
  localparam [31:0] BASE_LIMIT_WORD = BASE_MAX;
  localparam [5:0] WIDTH_LIMIT = WIDTH_LIMIT_WORD[5:0];
  localparam signed [15:0] QUARTER = QUARTER_WORD[15:0];
  localparam signed [15:0] BASE_LIMIT = BASE_LIMIT_WORD[15:0];

  reg signed [15:0] prep_centre_reg;
  reg        [ 5:0] prep_wide_reg;
  reg        [ 5:0] prep_narrow_reg;
  reg        [ 3:0] prep_avg_reg;

  wire       [ 5:0] wide_limited = (cfg_wide_field > WIDTH_LIMIT) ? WIDTH_LIMIT : cfg_wide_field;

  always @(posedge clk) begin
    if (prepare) begin
      prep_centre_reg <= QUARTER + cfg_delta;
      prep_wide_reg   <= wide_limited;
      prep_narrow_reg <= (cfg_narrow_field > wide_limited) ? wide_limited : cfg_narrow_field;
      if (cfg_avg_field == 4'd0) prep_avg_reg <= 4'd1;
      else if (cfg_avg_field > 4'd8) prep_avg_reg <= 4'd8;
      else prep_avg_reg <= cfg_avg_field;
    end
  end

  wire signed [15:0] prep_wide_low = prep_centre_reg - $signed({10'd0, prep_wide_reg});
  wire signed [15:0] prep_base_floor = prep_wide_low >>> 3;

  reg signed  [15:0] prep_centre_pipe_reg;
  reg signed  [15:0] prep_base_reg;
  reg         [ 5:0] prep_wide_pipe_reg;
  reg         [ 5:0] prep_narrow_pipe_reg;
  reg         [ 3:0] prep_avg_pipe_reg;

  always @(posedge clk) begin
    if (prepare) begin
      prep_centre_pipe_reg <= prep_centre_reg;
      prep_wide_pipe_reg <= prep_wide_reg;
      prep_narrow_pipe_reg <= prep_narrow_reg;
      prep_avg_pipe_reg <= prep_avg_reg;
      if (prep_base_floor < 0) prep_base_reg <= 16'sd0;
      else if (prep_base_floor > BASE_LIMIT) prep_base_reg <= BASE_LIMIT;
      else prep_base_reg <= prep_base_floor;
    end
  end

  // range bounds relative to the first bin of the window, k1 + 8 * lane
  wire signed [15:0] prep_offset = prep_centre_pipe_reg - (prep_base_reg <<< 3);

  reg signed [15:0] prep_wide_low_reg;
  reg signed [15:0] prep_wide_high_reg;
  reg signed [15:0] prep_narrow_low_reg;
  reg signed [15:0] prep_narrow_high_reg;
  reg [HALF_W-1:0] prep_base_final_reg;
  reg [3:0] prep_avg_final_reg;

  always @(posedge clk) begin
    if (prepare) begin
      prep_wide_low_reg <= prep_offset - $signed({10'd0, prep_wide_pipe_reg});
      prep_wide_high_reg <= prep_offset + $signed({10'd0, prep_wide_pipe_reg});
      prep_narrow_low_reg <= prep_offset - $signed({10'd0, prep_narrow_pipe_reg});
      prep_narrow_high_reg <= prep_offset + $signed({10'd0, prep_narrow_pipe_reg});
      prep_base_final_reg <= prep_base_reg[HALF_W-1:0];
      prep_avg_final_reg <= prep_avg_pipe_reg;
    end
  end

  // fields in use, loaded on the first row of a block with a new epoch
  reg [EPOCH_W-1:0] field_epoch_reg;
  reg signed [15:0] field_wide_low_reg;
  reg signed [15:0] field_wide_high_reg;
  reg signed [15:0] field_narrow_low_reg;
  reg signed [15:0] field_narrow_high_reg;
  reg [HALF_W-1:0] field_base_reg;
  reg [3:0] field_avg_reg;

  wire row_first = s_spec_row == 3'd0;
  wire row_last = s_spec_row == 3'd7;
  wire load = take & row_first & (s_spec_epoch != field_epoch_reg);

  always @(posedge clk) begin
    if (rst) begin
      field_epoch_reg <= {EPOCH_W{1'b0}};
    end else if (load) begin
      field_epoch_reg <= s_spec_epoch;
    end
  end

  always @(posedge clk) begin
    if (reset_load | load) begin
      field_wide_low_reg <= prep_wide_low_reg;
      field_wide_high_reg <= prep_wide_high_reg;
      field_narrow_low_reg <= prep_narrow_low_reg;
      field_narrow_high_reg <= prep_narrow_high_reg;
      field_base_reg <= prep_base_final_reg;
      field_avg_reg <= prep_avg_final_reg;
    end
  end

  wire signed [15:0] use_wide_low = load ? prep_wide_low_reg : field_wide_low_reg;
  wire signed [15:0] use_wide_high = load ? prep_wide_high_reg : field_wide_high_reg;
  wire signed [15:0] use_narrow_low = load ? prep_narrow_low_reg : field_narrow_low_reg;
  wire signed [15:0] use_narrow_high = load ? prep_narrow_high_reg : field_narrow_high_reg;
  wire [HALF_W-1:0] use_base = load ? prep_base_final_reg : field_base_reg;
  wire [3:0] use_avg = load ? prep_avg_final_reg : field_avg_reg;

  // centroid window position
  reg [7:0] window_pos_reg;
  reg window_fresh_reg;

  wire [7:0] window_last = (8'd1 << use_avg) - 8'd1;
  wire window_restart = load | window_fresh_reg;
  wire [7:0] window_pos_new = (window_restart | (window_pos_reg == window_last)) ? 8'd0 : window_pos_reg + 8'd1;
  wire [7:0] window_pos = row_first ? window_pos_new : window_pos_reg;

  always @(posedge clk) begin
    if (rst) begin
      window_pos_reg   <= 8'd0;
      window_fresh_reg <= 1'b1;
    end else if (take && row_first) begin
      window_pos_reg   <= window_pos_new;
      window_fresh_reg <= 1'b0;
    end
  end

  // tone window, rounding and range masks
  function [A_W-1:0] round12;
    input [SPEC_W-1:0] value;
    reg signed [SPEC_W:0] biased;
    reg signed [SPEC_W:0] shifted;
    begin
      biased  = $signed({value[SPEC_W-1], value}) + 2 - {{SPEC_W{1'b0}}, value[SPEC_W-1]};
      shifted = biased >>> 2;
      if (shifted > 2047) round12 = 12'h7FF;
      else round12 = shifted[A_W-1:0];
    end
  endfunction

  reg [LANES*8*A_W-1:0] window_reg;
  reg [LANES-1:0] mask_wide_reg;
  reg [LANES-1:0] mask_narrow_reg;

  // one shifter per half row
  wire [LANES*LANE_W-1:0] window_x_low;
  wire [LANES*LANE_W-1:0] window_y_low;
  wire [LANES*LANE_W-1:0] window_x_high;
  wire [LANES*LANE_W-1:0] window_y_high;

  dsc_tone_window #(
      .HALF  (HALF),
      .LANES (LANES),
      .LANE_W(LANE_W)
  ) u_window_x_low (
      .s_lanes (s_spec_x[0+:HALF*LANE_W]),
      .s_base  (use_base),
      .m_window(window_x_low)
  );

  dsc_tone_window #(
      .HALF  (HALF),
      .LANES (LANES),
      .LANE_W(LANE_W)
  ) u_window_y_low (
      .s_lanes (s_spec_y[0+:HALF*LANE_W]),
      .s_base  (use_base),
      .m_window(window_y_low)
  );

  dsc_tone_window #(
      .HALF  (HALF),
      .LANES (LANES),
      .LANE_W(LANE_W)
  ) u_window_x_high (
      .s_lanes (s_spec_x[HALF*LANE_W+:HALF*LANE_W]),
      .s_base  (use_base),
      .m_window(window_x_high)
  );

  dsc_tone_window #(
      .HALF  (HALF),
      .LANES (LANES),
      .LANE_W(LANE_W)
  ) u_window_y_high (
      .s_lanes (s_spec_y[HALF*LANE_W+:HALF*LANE_W]),
      .s_base  (use_base),
      .m_window(window_y_high)
  );

  genvar i;
  genvar e;
  generate
    for (i = 0; i < LANES; i = i + 1) begin : g_window
      wire [LANE_W-1:0] x_low = window_x_low[i*LANE_W+:LANE_W];
      wire [LANE_W-1:0] y_low = window_y_low[i*LANE_W+:LANE_W];
      wire [LANE_W-1:0] x_high = window_x_high[i*LANE_W+:LANE_W];
      wire [LANE_W-1:0] y_high = window_y_high[i*LANE_W+:LANE_W];
      localparam [31:0] POSITION_WORD = 8 * i;
      wire signed [15:0] position = {12'd0, s_spec_row} + POSITION_WORD[15:0];

      always @(posedge clk) begin
        if (tick) begin
          window_reg[(8*i+0)*A_W+:A_W] <= round12(x_low[0+:SPEC_W]);
          window_reg[(8*i+1)*A_W+:A_W] <= round12(x_low[SPEC_W+:SPEC_W]);
          window_reg[(8*i+2)*A_W+:A_W] <= round12(y_low[0+:SPEC_W]);
          window_reg[(8*i+3)*A_W+:A_W] <= round12(y_low[SPEC_W+:SPEC_W]);
          window_reg[(8*i+4)*A_W+:A_W] <= round12(x_high[0+:SPEC_W]);
          window_reg[(8*i+5)*A_W+:A_W] <= round12(x_high[SPEC_W+:SPEC_W]);
          window_reg[(8*i+6)*A_W+:A_W] <= round12(y_high[0+:SPEC_W]);
          window_reg[(8*i+7)*A_W+:A_W] <= round12(y_high[SPEC_W+:SPEC_W]);
          mask_wide_reg[i] <= (position >= use_wide_low) & (position <= use_wide_high);
          mask_narrow_reg[i] <= (position >= use_narrow_low) & (position <= use_narrow_high);
        end
      end
    end
  endgenerate

  // row flags along the matrix path: valid, first, last and epoch
  localparam FLAG_W = 2 + EPOCH_W;

  reg [STAGES-1:0] valid_line_reg;
  reg [FLAG_W-1:0] flag_line_reg  [0:STAGES-1];

  always @(posedge clk) begin
    if (rst) valid_line_reg <= {STAGES{1'b0}};
    else if (tick) valid_line_reg <= {valid_line_reg[STAGES-2:0], s_spec_valid};
  end

  always @(posedge clk) begin : flag_line_loop
    integer k;
    if (tick) begin
      flag_line_reg[0] <= {s_spec_epoch, row_last, row_first};
      for (k = 1; k < STAGES; k = k + 1) flag_line_reg[k] <= flag_line_reg[k-1];
    end
  end

  wire line_valid = valid_line_reg[STAGES-1];
  wire line_first = flag_line_reg[STAGES-1][0];
  wire line_last = flag_line_reg[STAGES-1][1];
  wire [EPOCH_W-1:0] line_epoch = flag_line_reg[STAGES-1][2+:EPOCH_W];

  // products, masks and lane pairs
  wire [PAIRS*PARTS*PAIR_W-1:0] pair_wide;
  wire [PAIRS*PARTS*PAIR_W-1:0] pair_narrow;

  genvar q;
  generate
    for (q = 0; q < PAIRS; q = q + 1) begin : g_pair
      dsc_tone_pair #(
          .A_W(A_W)
      ) u_pair (
          .clk          (clk),
          .tick         (tick),
          .s_window     (window_reg[2*q*8*A_W+:2*8*A_W]),
          .s_mask_wide  (mask_wide_reg[2*q+:2]),
          .s_mask_narrow(mask_narrow_reg[2*q+:2]),
          .m_wide       (pair_wide[q*PARTS*PAIR_W+:PARTS*PAIR_W]),
          .m_narrow     (pair_narrow[q*PARTS*PAIR_W+:PARTS*PAIR_W])
      );
    end
  endgenerate

  // lane sums over the pairs, two levels
  wire [2*PARTS*TONE_W-1:0] row_total;

  generate
    for (e = 0; e < 2 * PARTS; e = e + 1) begin : g_part_sum
      wire [PAIRS*PAIR_W-1:0] pairs;

      for (q = 0; q < PAIRS; q = q + 1) begin : g_gather
        if (e < PARTS) begin : g_narrow
          assign pairs[q*PAIR_W+:PAIR_W] = pair_narrow[(q*PARTS+e)*PAIR_W+:PAIR_W];
        end else begin : g_wide
          assign pairs[q*PAIR_W+:PAIR_W] = pair_wide[(q*PARTS+e-PARTS)*PAIR_W+:PAIR_W];
        end
      end

      dsc_tone_tree #(
          .COUNT (PAIRS),
          .IN_W  (PAIR_W),
          .OUT_W (TONE_W),
          .LEVELS(2)
      ) u_total (
          .clk   (clk),
          .tick  (tick),
          .s_data(pairs),
          .m_sum (row_total[e*TONE_W+:TONE_W])
      );
    end
  endgenerate

  // block sums and output
  reg [2*PARTS*TONE_W-1:0] block_sum_reg;
  reg [2*PARTS*TONE_W-1:0] tone_reg;
  reg tone_valid_reg;
  reg [EPOCH_W-1:0] tone_epoch_reg;
  reg [BLOCK_W-1:0] tone_block_reg;
  reg [BLOCK_W-1:0] tone_count_reg;

  generate
    for (e = 0; e < 2 * PARTS; e = e + 1) begin : g_block
      wire [TONE_W-1:0] row_sum = row_total[e*TONE_W+:TONE_W];
      wire [TONE_W-1:0] block_next = line_first ? row_sum : block_sum_reg[e*TONE_W+:TONE_W] + row_sum;

      always @(posedge clk) begin
        if (tick & line_valid) begin
          block_sum_reg[e*TONE_W+:TONE_W] <= block_next;
          if (line_last) tone_reg[e*TONE_W+:TONE_W] <= block_next;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      tone_valid_reg <= 1'b0;
      tone_count_reg <= {BLOCK_W{1'b0}};
    end else if (tick) begin
      tone_valid_reg <= line_valid & line_last;
      if (line_valid & line_last) tone_count_reg <= tone_count_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      tone_epoch_reg <= {EPOCH_W{1'b0}};
      tone_block_reg <= {BLOCK_W{1'b0}};
    end else if (tick & line_valid & line_last) begin
      tone_epoch_reg <= line_epoch;
      tone_block_reg <= tone_count_reg;
    end
  end

  assign m_tone_valid  = tone_valid_reg;
  assign m_tone_block  = tone_block_reg;
  assign m_tone_epoch  = tone_epoch_reg;
  assign m_tone_narrow = tone_reg[0+:PARTS*TONE_W];
  assign m_tone_wide   = tone_reg[PARTS*TONE_W+:PARTS*TONE_W];

  // power centroid
  dsc_tone_centroid #(
      .N(N)
  ) u_centroid (
      .clk           (clk),
      .rst           (rst),
      .tick          (tick),
      .s_fwd_valid   (s_fwd_valid),
      .s_fwd_row     (s_fwd_row),
      .s_fwd_x       (s_fwd_x),
      .s_fwd_y       (s_fwd_y),
      .s_valid       (s_spec_valid),
      .s_window_first(row_first & (window_pos == 8'd0)),
      .s_window_last (row_last & (window_pos == window_last)),
      .m_delta_valid (m_delta_valid),
      .m_delta       (m_delta),
      .m_delta_freq  (m_delta_freq),
      .stat_tone     (stat_tone)
  );

endmodule
