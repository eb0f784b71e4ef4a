`include "dsc_defs.vh"

module dsc_cpr_bps_min #(
    parameter COUNT = 16,
    parameter W     = 18
) (
    input                      clk,
    input                      tick,
    input  [      COUNT*W-1:0] s_metric,
    output [$clog2(COUNT)-1:0] m_index
);

  localparam IW = $clog2(COUNT);
  localparam QUARTERS = COUNT / 4;

  // two levels of pairwise minima, the lower index wins a tie
  reg [ W-1:0] best_reg [0:QUARTERS-1];
  reg [IW-1:0] index_reg[0:QUARTERS-1];

  genvar q;
  generate
    for (q = 0; q < QUARTERS; q = q + 1) begin : g_quarter
      localparam [IW-1:0] BASE = 4 * q;
      wire [W-1:0] metric_0 = s_metric[(4*q)*W+:W];
      wire [W-1:0] metric_1 = s_metric[(4*q+1)*W+:W];
      wire [W-1:0] metric_2 = s_metric[(4*q+2)*W+:W];
      wire [W-1:0] metric_3 = s_metric[(4*q+3)*W+:W];
      wire low_first = metric_0 <= metric_1;
      wire high_first = metric_2 <= metric_3;
      wire [W-1:0] low_best = low_first ? metric_0 : metric_1;
      wire [W-1:0] high_best = high_first ? metric_2 : metric_3;
      wire [1:0] low_index = low_first ? 2'd0 : 2'd1;
      wire [1:0] high_index = high_first ? 2'd2 : 2'd3;
      wire pick_low = low_best <= high_best;

      always @(posedge clk) begin
        if (tick) begin
          best_reg[q]  <= pick_low ? low_best : high_best;
          index_reg[q] <= BASE + {{(IW - 2) {1'b0}}, pick_low ? low_index : high_index};
        end
      end
    end
  endgenerate

  // remaining levels after the register
  generate
    if (QUARTERS == 4) begin : g_four
      wire low_first = best_reg[0] <= best_reg[1];
      wire high_first = best_reg[2] <= best_reg[3];
      wire [W-1:0] low_best = low_first ? best_reg[0] : best_reg[1];
      wire [W-1:0] high_best = high_first ? best_reg[2] : best_reg[3];
      wire [IW-1:0] low_index = low_first ? index_reg[0] : index_reg[1];
      wire [IW-1:0] high_index = high_first ? index_reg[2] : index_reg[3];
      assign m_index = (low_best <= high_best) ? low_index : high_index;
    end else begin : g_two
      assign m_index = (best_reg[0] <= best_reg[1]) ? index_reg[0] : index_reg[1];
    end
  endgenerate

endmodule
