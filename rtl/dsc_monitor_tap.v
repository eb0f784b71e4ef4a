`include "dsc_defs.vh"

module dsc_monitor_tap (
    input                                   clk,
    input                                   rst,
    input                                   tick,
    input                                   capture,
    input  [2*`DSC_NUM_TAPS*`DSC_TAP_W-1:0] s_tap,
    input                                   read_next,
    output [                           5:0] pointer,
    output [                          31:0] m_tap_word,
    output [                          15:0] m_dgd,
    output [                          15:0] m_pdl,
    output                                  m_done
);

  localparam TAP_W = `DSC_TAP_W;
  localparam NUM_TAPS = `DSC_NUM_TAPS;
  localparam TAPS_PER_FILTER = 15;
  localparam NUM_FILTERS = 4;
  localparam SNAP_W = 2 * NUM_TAPS * TAP_W;
  localparam COARSE_W = TAP_W - 4;
  localparam SQ_W = 15;
  localparam ENERGY_W = 18;
  localparam S0_W = 21;
  localparam S1_W = 25;
  localparam S2_W = 29;
  localparam SUM_W = 16;
  localparam A_W = 12;
  localparam PROD_W = 2 * A_W;
  localparam F_W = 26;
  localparam DET_W = 25;
  localparam MAG_W = 24;
  localparam RATIO_IN_W = 52;
  localparam [5:0] LAST_TAP = NUM_TAPS - 1;
  localparam [3:0] LAST_INDEX = TAPS_PER_FILTER - 1;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_PASS = 3'd1;
  localparam [2:0] ST_DRAIN = 3'd2;
  localparam [2:0] ST_PREP = 3'd3;
  localparam [2:0] ST_MUL = 3'd4;
  localparam [2:0] ST_DIV = 3'd5;
  localparam [2:0] ST_DONE = 3'd6;

  // snapshot and readout
  reg [SNAP_W-1:0] snap_reg;
  reg              snap_valid_reg;
  reg [       5:0] pointer_reg;

  always @(posedge clk) begin
    if (tick && capture) begin
      snap_reg <= s_tap;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      snap_valid_reg <= 1'b0;
      pointer_reg    <= 6'd0;
    end else begin
      if (tick && capture) begin
        snap_valid_reg <= 1'b1;
      end
      if (read_next) begin
        pointer_reg <= (pointer_reg == LAST_TAP) ? 6'd0 : pointer_reg + 1'b1;
      end
    end
  end

  wire [2*TAP_W-1:0] selected = snap_reg[2*TAP_W*pointer_reg+:2*TAP_W];

  assign pointer = pointer_reg;
  assign m_tap_word = {2'd0, pointer_reg, snap_valid_reg ? selected : {(2 * TAP_W) {1'b0}}};

  // figure engine
  reg  [2:0] state_reg;
  reg  [3:0] index_reg;
  reg  [2:0] drain_reg;
  reg  [1:0] prep_reg;
  wire       mul_done;
  wire       div_done;

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= ST_IDLE;
      index_reg <= 4'd0;
      drain_reg <= 3'd0;
      prep_reg  <= 2'd0;
    end else if (tick) begin
      if (capture) begin
        state_reg <= ST_PASS;
        index_reg <= 4'd0;
      end else begin
        case (state_reg)
          ST_PASS: begin
            index_reg <= index_reg + 1'b1;
            drain_reg <= 3'd0;
            if (index_reg == LAST_INDEX) state_reg <= ST_DRAIN;
          end
          ST_DRAIN: begin
            drain_reg <= drain_reg + 1'b1;
            prep_reg  <= 2'd0;
            if (drain_reg == 3'd3) state_reg <= ST_PREP;
          end
          ST_PREP: begin
            prep_reg <= prep_reg + 1'b1;
            if (prep_reg == 2'd3) state_reg <= ST_MUL;
          end
          ST_MUL:  if (mul_done) state_reg <= ST_DIV;
          ST_DIV:  if (div_done) state_reg <= ST_DONE;
          default: ;
        endcase
      end
    end
  end

  // pass over the tap index: squares of the coarse taps and the tap sums
  reg                           pass_valid_reg;
  reg [                    3:0] pass_index_reg;
  reg [ 2*NUM_FILTERS*SQ_W-1:0] square_reg;
  reg [2*NUM_FILTERS*SUM_W-1:0] tap_sum_reg;

  genvar part;
  generate
    for (part = 0; part < 2 * NUM_FILTERS; part = part + 1) begin : g_part
      // part 2f is the real and 2f+1 the imaginary part of filter f
      localparam [6:0] BASE = 2 * TAPS_PER_FILTER * (part / 2) + (part % 2);
      wire [6:0] slot = BASE + {2'b00, index_reg, 1'b0};
      wire signed [TAP_W-1:0] value = snap_reg[slot*TAP_W+:TAP_W];
      wire signed [COARSE_W-1:0] coarse = value[TAP_W-1:4];
      // the square of an 8-bit value is at most 2^14
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [2*COARSE_W-1:0] square = coarse * coarse;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        if (tick) begin
          square_reg[part*SQ_W+:SQ_W] <= square[SQ_W-1:0];
          if (capture) begin
            tap_sum_reg[part*SUM_W+:SUM_W] <= {SUM_W{1'b0}};
          end else if (state_reg == ST_PASS) begin
            tap_sum_reg[part*SUM_W+:SUM_W] <= tap_sum_reg[part*SUM_W+:SUM_W] +
                {{(SUM_W - TAP_W) {value[TAP_W-1]}}, value};
          end
        end
      end
    end
  endgenerate

  // energy per index, then its moments
  reg [ENERGY_W-1:0] energy;
  integer sq_index;

  always @(*) begin
    energy = {ENERGY_W{1'b0}};
    for (sq_index = 0; sq_index < 2 * NUM_FILTERS; sq_index = sq_index + 1) begin
      energy = energy + {{(ENERGY_W - SQ_W) {1'b0}}, square_reg[sq_index*SQ_W+:SQ_W]};
    end
  end

  reg                 energy_valid_reg;
  reg  [         3:0] energy_index_reg;
  reg  [ENERGY_W-1:0] energy_reg;
  reg                 moment_valid_reg;
  reg  [ENERGY_W-1:0] moment0_reg;
  reg  [    S1_W-1:0] moment1_reg;
  reg  [    S2_W-1:0] moment2_reg;
  reg  [    S0_W-1:0] s0_reg;
  reg  [    S1_W-1:0] s1_reg;
  reg  [    S2_W-1:0] s2_reg;

  wire [         7:0] index_sq = energy_index_reg * energy_index_reg;

  always @(posedge clk) begin
    if (rst) begin
      pass_valid_reg   <= 1'b0;
      energy_valid_reg <= 1'b0;
      moment_valid_reg <= 1'b0;
    end else if (tick) begin
      pass_valid_reg   <= (state_reg == ST_PASS) & ~capture;
      energy_valid_reg <= pass_valid_reg;
      moment_valid_reg <= energy_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (tick) begin
      pass_index_reg   <= index_reg;
      energy_index_reg <= pass_index_reg;
      energy_reg       <= energy;
      moment0_reg      <= energy_reg;
      moment1_reg      <= energy_reg * energy_index_reg;
      moment2_reg      <= energy_reg * index_sq;
      if (capture) begin
        s0_reg <= {S0_W{1'b0}};
        s1_reg <= {S1_W{1'b0}};
        s2_reg <= {S2_W{1'b0}};
      end else if (moment_valid_reg) begin
        s0_reg <= s0_reg + {{(S0_W - ENERGY_W) {1'b0}}, moment0_reg};
        s1_reg <= s1_reg + moment1_reg;
        s2_reg <= s2_reg + moment2_reg;
      end
    end
  end

  // tap-sum matrix: power and determinant
  reg signed  [PROD_W-1:0] power_reg      [0:2*NUM_FILTERS-1];
  reg signed  [PROD_W-1:0] det_part_reg   [              0:7];
  reg         [   F_W-1:0] power_sum_reg;
  reg signed  [ DET_W-1:0] det_re_reg;
  reg signed  [ DET_W-1:0] det_im_reg;
  reg         [ MAG_W-1:0] det_re_mag_reg;
  reg         [ MAG_W-1:0] det_im_mag_reg;

  wire signed [   A_W-1:0] a_part         [0:2*NUM_FILTERS-1];

  generate
    for (part = 0; part < 2 * NUM_FILTERS; part = part + 1) begin : g_sum
      // the four low bits are dropped by the scaling to 1.0 = 64
      /* verilator lint_off UNUSEDSIGNAL */
      wire [SUM_W-1:0] tap_sum = tap_sum_reg[part*SUM_W+:SUM_W];
      /* verilator lint_on UNUSEDSIGNAL */
      assign a_part[part] = tap_sum[SUM_W-1:4];
    end
  endgenerate

  // a_f = a_part[2f] + j a_part[2f+1], f = 0 XX, 1 XY, 2 YX, 3 YY
  integer power_index;
  reg [F_W-1:0] power_total;

  always @(*) begin
    power_total = {F_W{1'b0}};
    for (power_index = 0; power_index < 2 * NUM_FILTERS; power_index = power_index + 1) begin
      power_total = power_total + {{(F_W - PROD_W) {1'b0}}, power_reg[power_index]};
    end
  end

  always @(posedge clk) begin
    if (tick && state_reg == ST_PREP) begin
      for (power_index = 0; power_index < 2 * NUM_FILTERS; power_index = power_index + 1) begin
        power_reg[power_index] <= a_part[power_index] * a_part[power_index];
      end
      det_part_reg[0] <= a_part[0] * a_part[6];
      det_part_reg[1] <= a_part[1] * a_part[7];
      det_part_reg[2] <= a_part[2] * a_part[4];
      det_part_reg[3] <= a_part[3] * a_part[5];
      det_part_reg[4] <= a_part[0] * a_part[7];
      det_part_reg[5] <= a_part[1] * a_part[6];
      det_part_reg[6] <= a_part[2] * a_part[5];
      det_part_reg[7] <= a_part[3] * a_part[4];

      power_sum_reg <= power_total;
      det_re_reg <= det_part_reg[0] - det_part_reg[1] - det_part_reg[2] + det_part_reg[3];
      det_im_reg <= det_part_reg[4] + det_part_reg[5] - det_part_reg[6] - det_part_reg[7];

      det_re_mag_reg <= det_re_reg[DET_W-1] ? -det_re_reg[MAG_W-1:0] : det_re_reg[MAG_W-1:0];
      det_im_mag_reg <= det_im_reg[DET_W-1] ? -det_im_reg[MAG_W-1:0] : det_im_reg[MAG_W-1:0];
    end
  end

  // products, one bit per tick
  wire                 mul_start = tick & (state_reg == ST_PREP) & (prep_reg == 2'd3);
  wire [S2_W+S0_W-1:0] s2_s0;
  wire [   2*S1_W-1:0] s1_s1;
  wire [   2*S0_W-1:0] s0_s0;
  wire [  2*MAG_W-1:0] re_re;
  wire [  2*MAG_W-1:0] im_im;
  wire [    2*F_W-1:0] f_f;
  wire [          5:0] mul_each;

  dsc_monitor_mul #(
      .A_W(S2_W),
      .B_W(S0_W)
  ) u_s2_s0 (
      .clk      (clk),
      .rst      (rst),
      .tick     (tick),
      .start    (mul_start),
      .s_a      (s2_reg),
      .s_b      (s0_reg),
      .done     (mul_each[0]),
      .m_product(s2_s0)
  );

  dsc_monitor_mul #(
      .A_W(S1_W),
      .B_W(S1_W)
  ) u_s1_s1 (
      .clk      (clk),
      .rst      (rst),
      .tick     (tick),
      .start    (mul_start),
      .s_a      (s1_reg),
      .s_b      (s1_reg),
      .done     (mul_each[1]),
      .m_product(s1_s1)
  );

  dsc_monitor_mul #(
      .A_W(S0_W),
      .B_W(S0_W)
  ) u_s0_s0 (
      .clk      (clk),
      .rst      (rst),
      .tick     (tick),
      .start    (mul_start),
      .s_a      (s0_reg),
      .s_b      (s0_reg),
      .done     (mul_each[2]),
      .m_product(s0_s0)
  );

  dsc_monitor_mul #(
      .A_W(MAG_W),
      .B_W(MAG_W)
  ) u_re_re (
      .clk      (clk),
      .rst      (rst),
      .tick     (tick),
      .start    (mul_start),
      .s_a      (det_re_mag_reg),
      .s_b      (det_re_mag_reg),
      .done     (mul_each[3]),
      .m_product(re_re)
  );

  dsc_monitor_mul #(
      .A_W(MAG_W),
      .B_W(MAG_W)
  ) u_im_im (
      .clk      (clk),
      .rst      (rst),
      .tick     (tick),
      .start    (mul_start),
      .s_a      (det_im_mag_reg),
      .s_b      (det_im_mag_reg),
      .done     (mul_each[4]),
      .m_product(im_im)
  );

  dsc_monitor_mul #(
      .A_W(F_W),
      .B_W(F_W)
  ) u_f_f (
      .clk      (clk),
      .rst      (rst),
      .tick     (tick),
      .start    (mul_start),
      .s_a      (power_sum_reg),
      .s_b      (power_sum_reg),
      .done     (mul_each[5]),
      .m_product(f_f)
  );

  assign mul_done = &mul_each;

  // ratios
  reg  [RATIO_IN_W-1:0] spread_reg;
  reg  [RATIO_IN_W-1:0] energy_sq_reg;
  reg  [RATIO_IN_W-1:0] det_sq_reg;
  reg  [RATIO_IN_W-1:0] power_sq_reg;
  reg                   div_start_reg;
  wire [           1:0] div_each;

  always @(posedge clk) begin
    if (rst) begin
      div_start_reg <= 1'b0;
    end else if (tick) begin
      div_start_reg <= (state_reg == ST_MUL) & mul_done & ~capture;
    end
  end

  always @(posedge clk) begin
    if (tick && state_reg == ST_MUL && mul_done) begin
      spread_reg    <= {2'd0, s2_s0 - s1_s1};
      energy_sq_reg <= {10'd0, s0_s0};
      det_sq_reg    <= {3'd0, {1'b0, re_re} + {1'b0, im_im}};
      power_sq_reg  <= f_f;
    end
  end

  dsc_monitor_div #(
      .IN_W (RATIO_IN_W),
      .K    (10),
      .OUT_W(16)
  ) u_dgd (
      .clk       (clk),
      .rst       (rst),
      .tick      (tick),
      .start     (div_start_reg),
      .s_num     (spread_reg),
      .s_den     (energy_sq_reg),
      .done      (div_each[0]),
      .m_quotient(m_dgd)
  );

  dsc_monitor_div #(
      .IN_W (RATIO_IN_W),
      .K    (18),
      .OUT_W(16)
  ) u_pdl (
      .clk       (clk),
      .rst       (rst),
      .tick      (tick),
      .start     (div_start_reg),
      .s_num     (det_sq_reg),
      .s_den     (power_sq_reg),
      .done      (div_each[1]),
      .m_quotient(m_pdl)
  );

  assign div_done = &div_each & ~div_start_reg;
  assign m_done   = state_reg == ST_DONE;

endmodule
