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
localparam FFT_STAGES = (LOG2ROW + 1) / 2;
localparam CD_LATENCY = 42 + 6 * FFT_STAGES - (ROW + P) / P;
localparam CHAIN_LATENCY = FE_LATENCY + CD_LATENCY;

// a commit latched on root word 10b - LEAD is in flight until the root tick of
// word 10b + CHAIN_LATENCY + 4, by which time the last unit has loaded it
// whatever the gaps
localparam COMMIT_HOLD = LEAD + CHAIN_LATENCY + 4;
