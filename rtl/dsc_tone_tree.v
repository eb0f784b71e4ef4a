module dsc_tone_tree #(
    parameter COUNT = 4,
    parameter IN_W  = 24,
    parameter OUT_W = 26
) (
    input  [COUNT*IN_W-1:0] s_data,
    output [     OUT_W-1:0] m_sum
);

  localparam LEAVES = (COUNT <= 1) ? 1 : (1 << $clog2(COUNT));

  // heap order: node i sums nodes 2i+1 and 2i+2, leaves from LEAVES-1
  wire [OUT_W-1:0] node[0:2*LEAVES-2];

  genvar i;
  generate
    for (i = 0; i < LEAVES; i = i + 1) begin : g_leaf
      if (i < COUNT) begin : g_used
        assign node[LEAVES-1+i] = {{(OUT_W - IN_W) {s_data[i*IN_W+IN_W-1]}}, s_data[i*IN_W+:IN_W]};
      end else begin : g_empty
        assign node[LEAVES-1+i] = {OUT_W{1'b0}};
      end
    end
    for (i = 0; i < LEAVES - 1; i = i + 1) begin : g_node
      assign node[i] = node[2*i+1] + node[2*i+2];
    end
  endgenerate

  assign m_sum = node[0];

endmodule
