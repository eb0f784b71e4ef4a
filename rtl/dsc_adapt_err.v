`include "dsc_defs.vh"

module dsc_adapt_err (
    input                    clk,
    input                    tick,
    input  [2*`DSC_EQ_W-1:0] s_out,
    // bits below the rounding position are dropped by the rounding
    /* verilator lint_off UNUSEDSIGNAL */
    input  [  `DSC_PH_W-1:0] s_phase,
    /* verilator lint_on UNUSEDSIGNAL */
    input  [           15:0] s_radius,
    input  [            8:0] s_level,
    input                    s_dd,
    input                    s_rde,
    input                    s_grid,
    output [           23:0] m_err
);

  localparam YW = `DSC_EQ_W;
  localparam EW = 12;
  localparam SQ_W = 2 * YW;
  localparam TRIG_W = 10;
  localparam DEC_W = YW + TRIG_W;
  localparam CMA_W = YW + EW;
  localparam CAND_W = DEC_W + 1;
  localparam HALF_W = CAND_W - 9;
  localparam signed [YW+EW-7:0] ERR_MAX = 2047;
  localparam signed [YW+EW-7:0] ERR_MIN = -2048;
  localparam LQ_W = 18;
  localparam R3_W = LQ_W + 5;
  localparam DIFF_W = R3_W + 1;
  localparam BOUND_W = DEC_W;
  localparam TRIPLE_W = CAND_W;
  localparam GRID_W = EW + 9;

  wire signed [  YW-1:0] in_re = s_out[YW-1:0];
  wire signed [  YW-1:0] in_im = s_out[2*YW-1:YW];

  // angle, squares
  reg         [     7:0] angle_reg;
  reg signed  [SQ_W-1:0] sq_re_reg;
  reg signed  [SQ_W-1:0] sq_im_reg;
  reg signed  [  YW-1:0] y_re_e2_reg;
  reg signed  [  YW-1:0] y_im_e2_reg;
  reg         [    15:0] radius_e2_reg;
  reg         [     8:0] level_e2_reg;
  reg                    dd_e2_reg;
  reg         [LQ_W-1:0] level_sq_e2_reg;
  reg                    rde_e2_reg;
  reg                    grid_e2_reg;

  always @(posedge clk) begin
    if (tick) begin
      angle_reg       <= s_phase;
      sq_re_reg       <= in_re * in_re;
      sq_im_reg       <= in_im * in_im;
      level_sq_e2_reg <= s_level * s_level;
      rde_e2_reg      <= s_rde;
      y_re_e2_reg     <= in_re;
      y_im_e2_reg     <= in_im;
      radius_e2_reg   <= s_radius;
      level_e2_reg    <= s_level;
      dd_e2_reg       <= s_dd;
      grid_e2_reg     <= s_grid;
    end
  end

  // table lookup, modulus error
  wire [TRIG_W-1:0] cos_value;
  wire [TRIG_W-1:0] sin_value;

  dsc_adapt_sincos u_sincos (
      .s_angle(angle_reg),
      .m_cos  (cos_value),
      .m_sin  (sin_value)
  );

  // the low bits of the shifted sums are dropped on purpose
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SQ_W:0] modulus = {5'd0, radius_e2_reg} - {sq_re_reg[SQ_W-1], sq_re_reg}
                               - {sq_im_reg[SQ_W-1], sq_im_reg};

  /* verilator lint_on UNUSEDSIGNAL */

  reg signed [TRIG_W-1:0] cos_reg;
  reg signed [TRIG_W-1:0] sin_reg;
  reg signed [EW-1:0] dist_reg;
  reg signed [YW-1:0] y_re_e3_reg;
  reg signed [YW-1:0] y_im_e3_reg;
  reg [8:0] level_e3_reg;
  reg dd_e3_reg;
  reg grid_e3_reg;
  reg signed [BOUND_W-1:0] bound_e3_reg;

  // rde radii and their midpoints, multiples of the squared level
  wire [R3_W-1:0] level_sq = {5'd0, level_sq_e2_reg};
  reg [SQ_W-1:0] power_e3_reg;
  reg [R3_W-1:0] inner_e3_reg;
  reg [R3_W-1:0] low_e3_reg;
  reg [R3_W-1:0] middle_e3_reg;
  reg [R3_W-1:0] high_e3_reg;
  reg [R3_W-1:0] outer_e3_reg;
  reg rde_e3_reg;

  always @(posedge clk) begin
    if (tick) begin
      power_e3_reg  <= sq_re_reg + sq_im_reg;
      inner_e3_reg  <= level_sq << 1;
      low_e3_reg    <= (level_sq << 2) + (level_sq << 1);
      middle_e3_reg <= (level_sq << 3) + (level_sq << 1);
      high_e3_reg   <= (level_sq << 4) - (level_sq << 1);
      outer_e3_reg  <= (level_sq << 4) + (level_sq << 1);
      rde_e3_reg    <= rde_e2_reg;
    end
  end

  always @(posedge clk) begin
    if (tick) begin
      cos_reg      <= cos_value;
      sin_reg      <= sin_value;
      dist_reg     <= modulus[SQ_W-1:8];
      y_re_e3_reg  <= y_re_e2_reg;
      y_im_e3_reg  <= y_im_e2_reg;
      level_e3_reg <= level_e2_reg;
      dd_e3_reg    <= dd_e2_reg;
      grid_e3_reg  <= grid_e2_reg;
      bound_e3_reg <= ({11'd0, level_e2_reg} << 10) - ({11'd0, level_e2_reg} << 1);
    end
  end

  // products
  wire signed [TRIG_W-1:0] level = {1'b0, level_e3_reg};

  reg signed [DEC_W-1:0] rc_reg;
  reg signed [DEC_W-1:0] is_reg;
  reg signed [DEC_W-1:0] ic_reg;
  reg signed [DEC_W-1:0] rs_reg;
  reg signed [DEC_W-1:0] ac_reg;
  reg signed [DEC_W-1:0] as_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [CMA_W-1:0] cma_re_reg;
  reg signed [CMA_W-1:0] cma_im_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [YW-1:0] y_re_e4_reg;
  reg signed [YW-1:0] y_im_e4_reg;
  reg dd_e4_reg;
  reg grid_e4_reg;
  reg signed [BOUND_W-1:0] bound_e4_reg;

  // nearest rde radius, ties to the outer one
  wire [R3_W-1:0] power = {{(R3_W - SQ_W) {1'b0}}, power_e3_reg};
  wire [R3_W-1:0] target = (power < low_e3_reg) ? inner_e3_reg :
                           (power < high_e3_reg) ? middle_e3_reg : outer_e3_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [DIFF_W-1:0] rde_diff = {1'b0, target} - {1'b0, power};
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [DIFF_W-9:0] rde_shifted = rde_diff[DIFF_W-1:8];

  reg signed [EW-1:0] rde_dist_e4_reg;
  reg rde_e4_reg;

  always @(posedge clk) begin
    if (tick) begin
      if (rde_shifted > 2047) rde_dist_e4_reg <= 12'sd2047;
      else if (rde_shifted < -2048) rde_dist_e4_reg <= -12'sd2048;
      else rde_dist_e4_reg <= rde_shifted[EW-1:0];
      rde_e4_reg <= rde_e3_reg;
    end
  end

  always @(posedge clk) begin
    if (tick) begin
      rc_reg       <= y_re_e3_reg * cos_reg;
      is_reg       <= y_im_e3_reg * sin_reg;
      ic_reg       <= y_im_e3_reg * cos_reg;
      rs_reg       <= y_re_e3_reg * sin_reg;
      ac_reg       <= level * cos_reg;
      as_reg       <= level * sin_reg;
      cma_re_reg   <= y_re_e3_reg * dist_reg;
      cma_im_reg   <= y_im_e3_reg * dist_reg;
      y_re_e4_reg  <= y_re_e3_reg;
      y_im_e4_reg  <= y_im_e3_reg;
      dd_e4_reg    <= dd_e3_reg;
      grid_e4_reg  <= grid_e3_reg;
      bound_e4_reg <= bound_e3_reg;
    end
  end

  // decision signs, rounded decision candidates, saturated cma error
  wire signed [DEC_W:0] rc = {rc_reg[DEC_W-1], rc_reg};
  wire signed [DEC_W:0] is = {is_reg[DEC_W-1], is_reg};
  wire signed [DEC_W:0] ic = {ic_reg[DEC_W-1], ic_reg};
  wire signed [DEC_W:0] rs = {rs_reg[DEC_W-1], rs_reg};
  wire signed [CAND_W-1:0] ac = {ac_reg[DEC_W-1], ac_reg};
  wire signed [CAND_W-1:0] as = {as_reg[DEC_W-1], as_reg};
  localparam signed [CAND_W-1:0] HALF = 256;

  wire signed [DEC_W:0] dec_re = rc + is;
  wire signed [DEC_W:0] dec_im = ic - rs;
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [CAND_W-1:0] cand_mp = ac - as + HALF;
  wire signed [CAND_W-1:0] cand_pp = ac + as + HALF;
  wire signed [CAND_W-1:0] cand_nn = HALF - ac - as;
  wire signed [CAND_W-1:0] cand_pm = as - ac + HALF;
  /* verilator lint_on UNUSEDSIGNAL */

  wire signed [CMA_W-7:0] cma_re = cma_re_reg[CMA_W-1:6];
  wire signed [CMA_W-7:0] cma_im = cma_im_reg[CMA_W-1:6];

  reg sign_re_reg;
  reg sign_im_reg;
  reg signed [HALF_W-1:0] cand_mp_reg;
  reg signed [HALF_W-1:0] cand_pp_reg;
  reg signed [HALF_W-1:0] cand_nn_reg;
  reg signed [HALF_W-1:0] cand_pm_reg;
  reg signed [EW-1:0] cma_re_e5_reg;
  reg signed [EW-1:0] cma_im_e5_reg;
  reg signed [YW-1:0] y_re_e5_reg;
  reg signed [YW-1:0] y_im_e5_reg;
  reg dd_e5_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [CMA_W-1:0] rde_re_e5_reg;
  reg signed [CMA_W-1:0] rde_im_e5_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg rde_e5_reg;

  // 16qam decisions, outer level beyond twice the level
  wire signed [DEC_W:0] bound = {bound_e4_reg[BOUND_W-1], bound_e4_reg};
  wire outer_re = (dec_re >= bound) || (dec_re < -bound);
  wire outer_im = (dec_im >= bound) || (dec_im < -bound);

  reg outer_re_reg;
  reg outer_im_reg;
  reg grid_e5_reg;
  reg signed [TRIPLE_W-1:0] ac_e5_reg;
  reg signed [TRIPLE_W-1:0] as_e5_reg;
  reg signed [TRIPLE_W-1:0] ac3_e5_reg;
  reg signed [TRIPLE_W-1:0] as3_e5_reg;

  always @(posedge clk) begin
    if (tick) begin
      outer_re_reg <= outer_re;
      outer_im_reg <= outer_im;
      grid_e5_reg  <= grid_e4_reg;
      ac_e5_reg    <= ac;
      as_e5_reg    <= as;
      ac3_e5_reg   <= ac + (ac <<< 1);
      as3_e5_reg   <= as + (as <<< 1);
    end
  end

  always @(posedge clk) begin
    if (tick) begin
      rde_re_e5_reg <= y_re_e4_reg * rde_dist_e4_reg;
      rde_im_e5_reg <= y_im_e4_reg * rde_dist_e4_reg;
      rde_e5_reg    <= rde_e4_reg;
    end
  end

  always @(posedge clk) begin
    if (tick) begin
      sign_re_reg <= ~dec_re[DEC_W];
      sign_im_reg <= ~dec_im[DEC_W];
      cand_mp_reg <= cand_mp[CAND_W-1:9];
      cand_pp_reg <= cand_pp[CAND_W-1:9];
      cand_nn_reg <= cand_nn[CAND_W-1:9];
      cand_pm_reg <= cand_pm[CAND_W-1:9];

      if (cma_re > ERR_MAX) cma_re_e5_reg <= ERR_MAX[EW-1:0];
      else if (cma_re < ERR_MIN) cma_re_e5_reg <= ERR_MIN[EW-1:0];
      else cma_re_e5_reg <= cma_re[EW-1:0];

      if (cma_im > ERR_MAX) cma_im_e5_reg <= ERR_MAX[EW-1:0];
      else if (cma_im < ERR_MIN) cma_im_e5_reg <= ERR_MIN[EW-1:0];
      else cma_im_e5_reg <= cma_im[EW-1:0];

      y_re_e5_reg <= y_re_e4_reg;
      y_im_e5_reg <= y_im_e4_reg;
      dd_e5_reg   <= dd_e4_reg;
    end
  end

  // decided point rotated back, minus the output
  reg signed [HALF_W-1:0] point_re;
  reg signed [HALF_W-1:0] point_im;

  always @* begin
    case ({
      sign_re_reg, sign_im_reg
    })
      2'b11: begin
        point_re = cand_mp_reg;
        point_im = cand_pp_reg;
      end
      2'b10: begin
        point_re = cand_pp_reg;
        point_im = cand_pm_reg;
      end
      2'b01: begin
        point_re = cand_nn_reg;
        point_im = cand_mp_reg;
      end
      default: begin
        point_re = cand_pm_reg;
        point_im = cand_nn_reg;
      end
    endcase
  end

  // 16qam point rotated back, minus the output; the sums may wrap above
  // GRID_W bits, because the error itself always fits 12 bits
  wire signed [GRID_W-1:0] re_cos = outer_re_reg ? ac3_e5_reg : ac_e5_reg;
  wire signed [GRID_W-1:0] re_sin = outer_re_reg ? as3_e5_reg : as_e5_reg;
  wire signed [GRID_W-1:0] im_cos = outer_im_reg ? ac3_e5_reg : ac_e5_reg;
  wire signed [GRID_W-1:0] im_sin = outer_im_reg ? as3_e5_reg : as_e5_reg;
  wire signed [GRID_W-1:0] part_rc = sign_re_reg ? re_cos : -re_cos;
  wire signed [GRID_W-1:0] part_rs = sign_re_reg ? re_sin : -re_sin;
  wire signed [GRID_W-1:0] part_ic = sign_im_reg ? im_cos : -im_cos;
  wire signed [GRID_W-1:0] part_is = sign_im_reg ? im_sin : -im_sin;
  wire signed [GRID_W-1:0] y_re_up = {{(GRID_W - YW - 9) {y_re_e5_reg[YW-1]}}, y_re_e5_reg, 9'd0};
  wire signed [GRID_W-1:0] y_im_up = {{(GRID_W - YW - 9) {y_im_e5_reg[YW-1]}}, y_im_e5_reg, 9'd0};
  localparam signed [GRID_W-1:0] GRID_HALF = 256;
  // the rounding bits are dropped on purpose
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [GRID_W-1:0] grid_re = part_rc - part_is + GRID_HALF - y_re_up;
  wire signed [GRID_W-1:0] grid_im = part_rs + part_ic + GRID_HALF - y_im_up;
  /* verilator lint_on UNUSEDSIGNAL */

  wire signed [EW-1:0] dd_re = point_re - {{(EW - YW) {y_re_e5_reg[YW-1]}}, y_re_e5_reg};
  wire signed [EW-1:0] dd_im = point_im - {{(EW - YW) {y_im_e5_reg[YW-1]}}, y_im_e5_reg};

  function signed [EW-1:0] clamp_err;
    input signed [CMA_W-7:0] value;
    begin
      if (value > ERR_MAX) clamp_err = ERR_MAX[EW-1:0];
      else if (value < ERR_MIN) clamp_err = ERR_MIN[EW-1:0];
      else clamp_err = value[EW-1:0];
    end
  endfunction

  reg signed [EW-1:0] err_re_reg;
  reg signed [EW-1:0] err_im_reg;

  always @(posedge clk) begin
    if (tick) begin
      if (grid_e5_reg) begin
        err_re_reg <= grid_re[GRID_W-1:9];
        err_im_reg <= grid_im[GRID_W-1:9];
      end else if (rde_e5_reg) begin
        err_re_reg <= clamp_err(rde_re_e5_reg[CMA_W-1:6]);
        err_im_reg <= clamp_err(rde_im_e5_reg[CMA_W-1:6]);
      end else if (dd_e5_reg) begin
        err_re_reg <= dd_re;
        err_im_reg <= dd_im;
      end else begin
        err_re_reg <= cma_re_e5_reg;
        err_im_reg <= cma_im_e5_reg;
      end
    end
  end

  assign m_err = {err_im_reg, err_re_reg};

endmodule
