`include "dsc_defs.vh"

module dsc_fe_iq #(
    parameter P = 160
) (
    input                 clk,
    input                 tick,
    input      [P*10-1:0] s_i,
    input      [P*10-1:0] s_q,
    input      [    15:0] coef_a,
    input      [    15:0] coef_b,
    input      [    15:0] coef_c,
    output reg [P*11-1:0] m_i,
    output reg [P*11-1:0] m_q
);

  localparam IN_W = 10;
  localparam COEF_W = 16;
  localparam PROD_W = IN_W + COEF_W;
  localparam SUM_W = PROD_W + 1;
  localparam OUT_W = 11;
  localparam FRAC = 14;
  localparam signed [SUM_W-1:0] ROUND_HALF = 1 <<< (FRAC - 1);

  integer                    j;

  // products
  wire signed [  COEF_W-1:0] a = coef_a;
  wire signed [  COEF_W-1:0] b = coef_b;
  wire signed [  COEF_W-1:0] c = coef_c;
  reg         [P*PROD_W-1:0] ai_next;
  reg         [P*PROD_W-1:0] bq_next;
  reg         [P*PROD_W-1:0] ci_next;
  reg         [P*PROD_W-1:0] ai_reg;
  reg         [P*PROD_W-1:0] bq_reg;
  reg         [P*PROD_W-1:0] ci_reg;
  reg signed  [  PROD_W-1:0] in_i;
  reg signed  [  PROD_W-1:0] in_q;

  always @* begin
    for (j = 0; j < P; j = j + 1) begin
      in_i = {{(PROD_W - IN_W) {s_i[j*IN_W+IN_W-1]}}, s_i[j*IN_W+:IN_W]};
      in_q = {{(PROD_W - IN_W) {s_q[j*IN_W+IN_W-1]}}, s_q[j*IN_W+:IN_W]};
      ai_next[j*PROD_W+:PROD_W] = in_i * {{(PROD_W - COEF_W) {a[COEF_W-1]}}, a};
      bq_next[j*PROD_W+:PROD_W] = in_q * {{(PROD_W - COEF_W) {b[COEF_W-1]}}, b};
      ci_next[j*PROD_W+:PROD_W] = in_i * {{(PROD_W - COEF_W) {c[COEF_W-1]}}, c};
    end
  end

  always @(posedge clk) begin
    if (tick) begin
      ai_reg <= ai_next;
      bq_reg <= bq_next;
      ci_reg <= ci_next;
    end
  end

  // round half up to half lsb and saturate
  reg        [P*OUT_W-1:0] i_next;
  reg        [P*OUT_W-1:0] q_next;
  reg signed [  SUM_W-1:0] sum_i;
  reg signed [  SUM_W-1:0] sum_q;
  reg signed [ PROD_W-1:0] ai;
  reg signed [ PROD_W-1:0] bq;
  reg signed [ PROD_W-1:0] ci;

  always @* begin
    for (j = 0; j < P; j = j + 1) begin
      ai = ai_reg[j*PROD_W+:PROD_W];
      bq = bq_reg[j*PROD_W+:PROD_W];
      ci = ci_reg[j*PROD_W+:PROD_W];
      sum_i = {ai[PROD_W-1], ai} + ROUND_HALF;
      sum_q = {bq[PROD_W-1], bq} + {ci[PROD_W-1], ci} + ROUND_HALF;
      i_next[j*OUT_W+:OUT_W] = saturate(sum_i);
      q_next[j*OUT_W+:OUT_W] = saturate(sum_q);
    end
  end

  always @(posedge clk) begin
    if (tick) begin
      m_i <= i_next;
      m_q <= q_next;
    end
  end

  // drops the low bits, so only the bits above FRAC are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [OUT_W-1:0] saturate;
    input [SUM_W-1:0] value;
    begin
      if (value[SUM_W-1:FRAC+OUT_W-1] == {(SUM_W - FRAC - OUT_W + 1) {value[SUM_W-1]}})
        saturate = value[FRAC+:OUT_W];
      else saturate = {value[SUM_W-1], {(OUT_W - 1) {~value[SUM_W-1]}}};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
