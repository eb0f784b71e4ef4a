`include "dsc_defs.vh"

module dsc_cd_framer #(
    parameter P = 160,
    parameter N = 2048,
    parameter W = `DSC_FE_W
) (
    input                     clk,
    input                     rst,
    input                     tick,
    input                     s_valid,
    input  [`DSC_EPOCH_W-1:0] s_epoch,
    input  [       2*P*W-1:0] s_data,
    output                    m_valid,
    output [             2:0] m_row,
    output [`DSC_EPOCH_W-1:0] m_epoch,
    output [   2*(N/8)*W-1:0] m_data
);

  // shared size header, not every size is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "dsc_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SAMPLE_W = 2 * W;
  localparam WORD_W = P * SAMPLE_W;
  localparam ROW_W = ROW * SAMPLE_W;

  // row schedule, in words counted from the word of block b's first sample
  function integer row_start;
    input integer j;
    row_start = LEAD * P - OVL + j * ROW;
  endfunction

  function integer row_done;
    input integer j;
    row_done = (row_start(j) + ROW - 1) / P;
  endfunction

  function integer row_emit;
    input integer j;
    integer i;
    integer e;
    begin
      e = (row_done(0) > LEAD) ? row_done(0) : LEAD;
      for (i = 1; i <= j; i = i + 1) e = (row_done(i) > e + 1) ? row_done(i) : e + 1;
      row_emit = e;
    end
  endfunction

  function integer window_depth;
    input integer rows;
    integer j;
    integer d;
    begin
      d = 0;
      for (j = 0; j < rows; j = j + 1)
      if (row_emit(j) - row_start(j) / P > d) d = row_emit(j) - row_start(j) / P;
      window_depth = d;
    end
  endfunction

  localparam DEPTH = window_depth(8);

  function integer row_base;
    input integer j;
    row_base = row_start(j) - (row_emit(j) - DEPTH) * P;
  endfunction

  // emission phase within the hop, four bits per row
  function [31:0] emit_phases;
    input integer rows;
    integer j;
    begin
      emit_phases = 32'd0;
      for (j = 0; j < rows; j = j + 1)
      emit_phases = emit_phases | ((row_emit(j) - LEAD) << (4 * j));
    end
  endfunction

  localparam [31:0] PHASES = emit_phases(8);
  localparam [31:0] LATCH_PHASE = LATCH_POS;

  // word phase
  reg  [3:0] phase_reg;
  wire       take = tick & s_valid;

  always @(posedge clk) begin
    if (rst) phase_reg <= 4'd0;
    else if (take) phase_reg <= (phase_reg == 4'd9) ? 4'd0 : phase_reg + 4'd1;
  end

  // stored words and their fill marks, word 0 the oldest
  reg [DEPTH*WORD_W-1:0] hist_reg;
  reg [       DEPTH-1:0] filled_reg;

  always @(posedge clk) begin
    if (rst) filled_reg <= {DEPTH{1'b0}};
    else if (take) filled_reg <= {1'b1, filled_reg[DEPTH-1:1]};
  end

  generate
    if (DEPTH > 1) begin : g_shift
      always @(posedge clk) begin
        if (take) hist_reg <= {s_data, hist_reg[DEPTH*WORD_W-1:WORD_W]};
      end
    end else begin : g_single
      always @(posedge clk) begin
        if (take) hist_reg <= s_data;
      end
    end
  endgenerate

  // window of stored words and the incoming word, unwritten words as zero
  wire [(DEPTH+1)*WORD_W-1:0] window;

  genvar k;
  generate
    for (k = 0; k < DEPTH; k = k + 1) begin : g_window
      assign window[k*WORD_W+:WORD_W] = hist_reg[k*WORD_W+:WORD_W] & {WORD_W{filled_reg[k]}};
    end
  endgenerate
  assign window[DEPTH*WORD_W+:WORD_W] = s_data;

  // row that leaves on this phase
  reg           emit;
  reg     [2:0] emit_row;
  integer       j;

  always @* begin
    emit     = 1'b0;
    emit_row = 3'd0;
    for (j = 0; j < 8; j = j + 1) begin
      if (phase_reg == PHASES[4*j+:4]) begin
        emit     = 1'b1;
        emit_row = j[2:0];
      end
    end
  end

  wire [8*ROW_W-1:0] candidates;

  genvar r;
  generate
    for (r = 0; r < 8; r = r + 1) begin : g_candidate
      assign candidates[r*ROW_W+:ROW_W] = window[row_base(r)*SAMPLE_W+:ROW_W];
    end
  endgenerate

  // block epochs
  reg  [`DSC_EPOCH_W-1:0] next_epoch_reg;
  reg  [`DSC_EPOCH_W-1:0] block_epoch_reg;
  wire [`DSC_EPOCH_W-1:0] block_epoch = (phase_reg == 4'd0) ? next_epoch_reg : block_epoch_reg;

  always @(posedge clk) begin
    if (rst) begin
      next_epoch_reg  <= {`DSC_EPOCH_W{1'b0}};
      block_epoch_reg <= {`DSC_EPOCH_W{1'b0}};
    end else if (take) begin
      if (phase_reg == LATCH_PHASE[3:0]) next_epoch_reg <= s_epoch;
      block_epoch_reg <= block_epoch;
    end
  end

  // output row
  reg                    m_valid_reg;
  reg [             2:0] m_row_reg;
  reg [`DSC_EPOCH_W-1:0] m_epoch_reg;
  reg [       ROW_W-1:0] m_data_reg;

  always @(posedge clk) begin
    if (rst) m_valid_reg <= 1'b0;
    else if (tick) m_valid_reg <= s_valid & emit;
  end

  always @(posedge clk) begin
    if (take & emit) begin
      m_row_reg   <= emit_row;
      m_epoch_reg <= block_epoch;
      m_data_reg  <= candidates[emit_row*ROW_W+:ROW_W];
    end
  end

  assign m_valid = m_valid_reg;
  assign m_row   = m_row_reg;
  assign m_epoch = m_epoch_reg;
  assign m_data  = m_data_reg;

endmodule
