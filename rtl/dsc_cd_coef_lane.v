`include "dsc_defs.vh"

module dsc_cd_coef_lane #(
    parameter N = 2048,
    parameter CW = 10,
    parameter EDGE = 0,
    parameter BIN = 0
) (
    input                    clk,
    input                    tick,
    input                    s_write,
    input                    s_write_set,
    input         [    13:0] s_base,
    input         [    13:0] s_slope,
    input                    s_cross_valid,
    input                    s_cross_set,
    input  signed [     3:0] s_offset,
    input                    s_phase_valid,
    input                    s_phase_set,
    input         [    13:0] s_row_term,
    input                    s_table_valid,
    // inner lanes take no magnitude
    /* verilator lint_off UNUSEDSIGNAL */
    input  signed [    12:0] s_shift,
    input                    s_scale_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    output        [2*CW-1:0] m_coef
);

  `include "dsc_cd_sincos.vh"

  // coefficient sets, upper 14 bits of each phase term
  reg [13:0] set_base_reg [0:1];
  reg [13:0] set_slope_reg[0:1];

  always @(posedge clk) begin
    if (tick & s_write) begin
      set_base_reg[s_write_set]  <= s_base;
      set_slope_reg[s_write_set] <= s_slope;
    end
  end

  // cross term
  wire signed [13:0] slope = set_slope_reg[s_cross_set];
  wire signed [13:0] cross_term = slope * s_offset;
  reg         [13:0] cross_reg;

  always @(posedge clk) begin
    if (tick & s_cross_valid) cross_reg <= cross_term;
  end

  // phase, rounded to 1/1024 turn, folded into the first octant
  // bits 3:0 are the rounding to 1/1024 turn
  /* verilator lint_off UNUSEDSIGNAL */
  wire [13:0] theta = set_base_reg[s_phase_set] + cross_reg + s_row_term + 14'd8;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ 2:0] octant = theta[13:11];
  wire [ 6:0] fraction = theta[10:4];
  wire [ 7:0] index = octant[0] ? 8'd128 - {1'b0, fraction} : {1'b0, fraction};
  reg  [ 7:0] index_reg;
  reg  [ 2:0] octant_reg;

  always @(posedge clk) begin
    if (tick & s_phase_valid) begin
      index_reg  <= index;
      octant_reg <= octant;
    end
  end

  // table, octant unfolding, e = cos - j sin
  wire [    16:0] entry = dsc_cd_sincos(index_reg);
  wire            swap = octant_reg[0] ^ octant_reg[1];
  wire            negate_cos = octant_reg[2] ^ octant_reg[1];
  wire            negate_sin = octant_reg[2];
  wire [  CW-1:0] cos_table = {1'b0, entry[16:8]};
  wire [  CW-1:0] sin_table = {2'b00, entry[7:0]};
  wire [  CW-1:0] cos_mag = swap ? sin_table : cos_table;
  wire [  CW-1:0] sin_mag = swap ? cos_table : sin_table;
  reg  [2*CW-1:0] phase_reg;

  always @(posedge clk) begin
    if (tick & s_table_valid) begin
      phase_reg[0+:CW]  <= negate_cos ? -cos_mag : cos_mag;
      phase_reg[CW+:CW] <= negate_sin ? sin_mag : -sin_mag;
    end
  end

  generate
    if (EDGE) begin : g_edge
      `include "dsc_cd_rrc_table.vh"

      localparam [31:0] LANE_BIN = BIN;
      localparam [31:0] BAND_START = RRC_BS;
      localparam [31:0] BAND_END = RRC_BE;

      // magnitude at the bin distance, 1.0 = 1024
      wire signed [13:0] distance = $signed(LANE_BIN[13:0]) + s_shift;
      wire [12:0] reach = distance[13] ? -distance[12:0] : distance[12:0];
      wire [RRC_INDEX_W-1:0] table_index = reach[RRC_INDEX_W-1:0] - BAND_START[RRC_INDEX_W-1:0];
      wire [9:0] entry_value = dsc_cd_rrc(table_index);
      wire [10:0] taper = (reach < BAND_START[12:0]) ? 11'd1024
                        : (reach > BAND_END[12:0]) ? 11'd0 : {1'b0, entry_value};
      reg [10:0] taper_reg;

      always @(posedge clk) begin
        if (tick & s_table_valid) taper_reg <= taper;
      end

      // h = rnd(T e, 10) per component, T at 1.0 = 1024 and e at the scale of h
      wire signed [CW-1:0] e_re = phase_reg[0+:CW];
      wire signed [CW-1:0] e_im = phase_reg[CW+:CW];
      wire signed [11:0] scale = {1'b0, taper_reg};
      wire signed [CW+11:0] product_re = e_re * scale;
      wire signed [CW+11:0] product_im = e_im * scale;
      // the top bits only carry the sign, since |T e| <= 2^(CW + 8)
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [CW+11:0] rounded_re = product_re + 511 + {{(CW + 11) {1'b0}}, ~product_re[CW+11]};
      wire signed [CW+11:0] rounded_im = product_im + 511 + {{(CW + 11) {1'b0}}, ~product_im[CW+11]};
      /* verilator lint_on UNUSEDSIGNAL */
      reg [2*CW-1:0] coef_reg;

      always @(posedge clk) begin
        if (tick & s_scale_valid) begin
          coef_reg[0+:CW]  <= rounded_re[10+:CW];
          coef_reg[CW+:CW] <= rounded_im[10+:CW];
        end
      end

      assign m_coef = coef_reg;
    end else begin : g_inner
      assign m_coef = phase_reg;
    end
  endgenerate

endmodule
