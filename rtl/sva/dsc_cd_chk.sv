module dsc_cd_chk #(
    parameter P = 160,
    parameter N = 2048
) (
    input       clk,
    input       rst,
    input       tick,
    input       s_fe_valid,
    input       s_fe_first,
    input [3:0] phase,
    input       row_valid,
    input       row_valid_y,
    input       spec_valid,
    input       spec_valid_y,
    input [2:0] spec_row,
    input [3:0] spec_tag,
    input       coef_valid,
    input [2:0] coef_row,
    input [1:0] coef_epoch,
    input       time_valid,
    input       time_valid_y,
    input       m_cd_valid,
    input       m_cd_first,
    input       out_valid_y,
    input       out_first_y
);

  // registers start from random values, so nothing is checked until a reset has been seen
  logic reset_seen;
  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  wire unchecked = rst || !reset_seen;

  localparam ROW = N / 8;
  localparam ROW_STAGES = ($clog2(ROW) + 1) / 2;
  localparam LATENCY = 41 + 6 * ROW_STAGES - (ROW + P) / P;

  integer words;

  always_ff @(posedge clk) begin
    if (rst) words <= 0;
    else if (tick && s_fe_valid) words <= words + 1;
  end

  first_marks_hop :
  assert property (@(posedge clk) disable iff (unchecked)
      (tick && s_fe_valid) |-> (s_fe_first == (phase == 4'd0)));

  // the coefficient row meets the bin row of the same k1 and epoch
  coefficient_meets_spectrum :
  assert property (@(posedge clk) disable iff (unchecked)
      tick |-> (coef_valid == spec_valid)
               && (!spec_valid || (coef_row == spec_row && coef_epoch == spec_tag[1:0])));

  polarizations_in_step :
  assert property (@(posedge clk) disable iff (unchecked)
      (row_valid == row_valid_y) && (spec_valid == spec_valid_y) && (time_valid == time_valid_y)
      && (m_cd_valid == out_valid_y) && (m_cd_first == out_first_y));

  // CD word w is loaded on the tick that takes FE word w + LATENCY
  latency_from_fe_word :
  assert property (@(posedge clk) disable iff (unchecked)
      (tick && s_fe_valid) |-> (m_cd_valid == (words > LATENCY)));

  first_from_fe_word :
  assert property (@(posedge clk) disable iff (unchecked)
      (tick && s_fe_valid && m_cd_valid) |-> (m_cd_first == ((words - LATENCY - 1) % 10 == 0)));

endmodule

bind dsc_cd dsc_cd_chk #(
    .P(P),
    .N(N)
) u_dsc_cd_chk (
    .clk         (clk),
    .rst         (rst),
    .tick        (tick),
    .s_fe_valid  (s_fe_valid),
    .s_fe_first  (s_fe_first),
    .phase       (phase_reg),
    .row_valid   (row_valid),
    .row_valid_y (row_valid_y),
    .spec_valid  (spec_valid),
    .spec_valid_y(spec_valid_y),
    .spec_row    (spec_row),
    .spec_tag    (spec_tag),
    .coef_valid  (coef_valid),
    .coef_row    (coef_row),
    .coef_epoch  (coef_epoch),
    .time_valid  (time_valid),
    .time_valid_y(time_valid_y),
    .m_cd_valid  (m_cd_valid),
    .m_cd_first  (m_cd_first),
    .out_valid_y (out_valid_y),
    .out_first_y (out_first_y)
);
