`include "dsc_defs.vh"

module dsc_cpr_slip #(
    parameter NG = 20
) (
    input              clk,
    input              rst,
    input              tick,
    input              s_valid,
    input  [      3:0] s_shift,
    input  [NG*14-1:0] s_phase,
    output             m_slip,
    output [     15:0] m_count,
    output [     13:0] m_phase
);

  localparam signed [13:0] LIMIT = 14'sd512;

  reg         [  21:0] track_reg;
  reg                  track_seen_reg;
  reg                  outside_reg;
  reg         [  15:0] count_reg;
  reg         [  13:0] phase_reg;

  wire        [  13:0] last = s_phase[(NG-1)*14+:14];
  wire signed [  21:0] error = {last, 8'd0} - track_reg;
  wire signed [  21:0] step = error >>> s_shift;

  // distance of each group from the track
  wire        [NG-1:0] group_outside;

  genvar m;
  generate
    for (m = 0; m < NG; m = m + 1) begin : g_group
      wire signed [13:0] distance = s_phase[m*14+:14] - track_reg[21:8];
      assign group_outside[m] = distance > LIMIT || distance < -LIMIT;
    end
  endgenerate

  wire outside = track_seen_reg && |group_outside;
  wire slip = tick && s_valid && outside && !outside_reg;

  always @(posedge clk) begin
    if (rst) begin
      track_reg <= 22'd0;
      track_seen_reg <= 1'b0;
      outside_reg <= 1'b0;
      count_reg <= 16'd0;
      phase_reg <= 14'd0;
    end else if (tick && s_valid) begin
      track_reg <= track_seen_reg ? track_reg + step : {last, 8'd0};
      track_seen_reg <= 1'b1;
      outside_reg <= outside;
      count_reg <= count_reg + {15'd0, slip};
      phase_reg <= last;
    end
  end

  assign m_slip  = slip;
  assign m_count = count_reg;
  assign m_phase = phase_reg;

endmodule
