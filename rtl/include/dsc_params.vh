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
localparam MIMO_LATENCY = 6;
localparam FOE_LATENCY = 7;
localparam CPR_GROUPS = P / 8;
localparam CPR_AHEAD = (14 + CPR_GROUPS - 1) / CPR_GROUPS;
localparam CPR_LATENCY = 28 + 2 * CPR_AHEAD;
localparam DEMAP_LATENCY = 6;
localparam FRONT_LATENCY = FE_LATENCY + CD_LATENCY + MIMO_LATENCY;
localparam CHAIN_LATENCY = FRONT_LATENCY + FOE_LATENCY + CPR_LATENCY + DEMAP_LATENCY;

// the phase of an EQ word comes back from the carrier recovery after the
// frequency and carrier recovery latencies
localparam PH_DELAY = FOE_LATENCY + CPR_LATENCY;

// a commit latched on root word 10b - LEAD is in flight until the root tick of
// word 10b + CHAIN_LATENCY + 4, by which time the last unit has loaded it
// whatever the gaps
localparam COMMIT_HOLD = LEAD + CHAIN_LATENCY + 4;
