module dsc_tone_tree #(
    parameter COUNT  = 4,
    parameter IN_W   = 24,
    parameter OUT_W  = 26,
    parameter RADIX  = 4,
    parameter LEVELS = 2
) (
    input                   clk,
    input                   tick,
    input  [COUNT*IN_W-1:0] s_data,
    output [     OUT_W-1:0] m_sum
);

  // Level l < LEVELS sums groups of RADIX nodes of level l - 1, and the last
  // level sums what is left. Levels beyond a single node are plain registers.
  function integer nodes;
    input integer level;
    integer l;
    begin
      nodes = COUNT;
      for (l = 1; l <= level; l = l + 1) nodes = (l == LEVELS) ? 1 : (nodes + RADIX - 1) / RADIX;
    end
  endfunction

  function integer leaves;
    input integer level;
    integer l;
    begin
      leaves = 1;
      for (l = 1; l <= level; l = l + 1) leaves = (l == LEVELS) ? COUNT : leaves * RADIX;
      if (leaves > COUNT) leaves = COUNT;
    end
  endfunction

  // a node holds the exact sum of its leaves, and OUT_W bits at the most
  function integer width;
    input integer level;
    begin
      width = IN_W + $clog2(leaves(level));
      if (width > OUT_W || level == LEVELS) width = OUT_W;
    end
  endfunction

  function integer offset;
    input integer level;
    integer l;
    begin
      offset = 0;
      for (l = 0; l < level; l = l + 1) offset = offset + nodes(l) * width(l);
    end
  endfunction

  wire [offset(LEVELS+1)-1:0] node;

  assign node[0+:COUNT*IN_W] = s_data;

  genvar l;
  genvar n;
  generate
    for (l = 1; l <= LEVELS; l = l + 1) begin : g_level
      localparam W = width(l);
      localparam CHILD_W = width(l - 1);
      localparam CHILD_BASE = offset(l - 1);
      localparam CHILDREN = nodes(l - 1);
      localparam GROUP = (l == LEVELS) ? CHILDREN : RADIX;

      reg [nodes(l)*W-1:0] sum_reg;

      for (n = 0; n < nodes(l); n = n + 1) begin : g_node
        localparam FIRST = n * GROUP;
        localparam LAST = (FIRST + GROUP < CHILDREN) ? FIRST + GROUP : CHILDREN;

        reg [W-1:0] sum;

        always @* begin : add
          integer c;
          reg [CHILD_W-1:0] child;
          sum = {W{1'b0}};
          for (c = FIRST; c < LAST; c = c + 1) begin
            child = node[CHILD_BASE+c*CHILD_W+:CHILD_W];
            sum   = sum + {{(W - CHILD_W) {child[CHILD_W-1]}}, child};
          end
        end

        always @(posedge clk) begin
          if (tick) sum_reg[n*W+:W] <= sum;
        end
      end

      assign node[offset(l)+:nodes(l)*W] = sum_reg;
    end
  endgenerate

  assign m_sum = node[offset(LEVELS)+:OUT_W];

endmodule
