module dsc_tone_window #(
    parameter HALF   = 128,
    parameter LANES  = 16,
    parameter LANE_W = 28
) (
    input  [ HALF*LANE_W-1:0] s_lanes,
    input  [$clog2(HALF)-1:0] s_base,
    output [LANES*LANE_W-1:0] m_window
);

  localparam LEVELS = $clog2(HALF);
  localparam TOP_LANES = LANES + HALF - 1;

  // lanes kept after level l, and where they sit in the level vector
  function integer keep_of;
    input integer level;
    begin
      keep_of = LANES + (1 << level) - 1;
    end
  endfunction

  function integer offset_of;
    input integer level;
    integer m;
    begin
      offset_of = 0;
      for (m = LEVELS - 1; m > level; m = m - 1) offset_of = offset_of + keep_of(m);
    end
  endfunction

  localparam TOTAL = offset_of(-1);

  // largest shift first, so every level keeps only the lanes that the
  // smaller shifts after it can still reach
  wire [TOP_LANES*LANE_W-1:0] padded = {{((TOP_LANES - HALF) * LANE_W) {1'b0}}, s_lanes};
  wire [    TOTAL*LANE_W-1:0] level_lanes;

  genvar l;
  genvar i;
  generate
    for (l = LEVELS - 1; l >= 0; l = l - 1) begin : g_level
      localparam KEEP = keep_of(l);
      localparam OUT = offset_of(l);
      localparam IN = offset_of(l + 1);

      for (i = 0; i < KEEP; i = i + 1) begin : g_lane
        wire [LANE_W-1:0] stay;
        wire [LANE_W-1:0] move;

        if (l == LEVELS - 1) begin : g_first
          assign stay = padded[i*LANE_W+:LANE_W];
          assign move = padded[(i+(1<<l))*LANE_W+:LANE_W];
        end else begin : g_next
          assign stay = level_lanes[(IN+i)*LANE_W+:LANE_W];
          assign move = level_lanes[(IN+i+(1<<l))*LANE_W+:LANE_W];
        end

        assign level_lanes[(OUT+i)*LANE_W+:LANE_W] = s_base[l] ? move : stay;
      end
    end
  endgenerate

  assign m_window = level_lanes[offset_of(0)*LANE_W+:LANES*LANE_W];

endmodule
