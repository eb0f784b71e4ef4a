// derived sizes; include inside a module that declares P and N
localparam SYMS = P / 2;
localparam HOP = 10 * P;
localparam OVL = N - HOP;
localparam ROW = N / 8;
localparam LEAD = (OVL + P - 1) / P;
localparam LATCH_POS = 10 - LEAD;
localparam LOG2N = $clog2(N);
localparam LOG2ROW = $clog2(ROW);

// latency in words: a unit's output register holds the word of root word w
// after the unit tick of root word w + latency
localparam FE_LATENCY = 9;
