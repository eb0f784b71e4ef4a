`include "dsc_defs.vh"

module dsc_cd_deframer #(
    parameter P = 160,
    parameter N = 2048,
    parameter W = `DSC_CD_W
) (
    input                     clk,
    input                     rst,
    input                     tick,
    input                     s_valid,
    input  [             2:0] s_row,
    input  [`DSC_EPOCH_W-1:0] s_epoch,
    input  [   2*(N/8)*W-1:0] s_data,
    output                    m_valid,
    output                    m_first,
    output [`DSC_EPOCH_W-1:0] m_epoch,
    output [       2*P*W-1:0] m_data
);

  // shared size header, not every size is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "dsc_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SAMPLE_W = 2 * W;
  localparam WORD_W = P * SAMPLE_W;
  localparam ROW_W = ROW * SAMPLE_W;
  localparam SLOTS = 4;
  localparam [1:0] LAST_WAIT = 2'd2;
  localparam KEEP = OVL / 2;

  wire take = tick & s_valid;

  // row slots, row n1 in slot n1 mod 4
  reg [SLOTS*ROW_W-1:0] slot_reg;

  genvar s;
  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_slot
      always @(posedge clk) begin
        if (take && s_row[1:0] == s) slot_reg[s*ROW_W+:ROW_W] <= s_data;
      end
    end
  endgenerate

  // word i of a block, element p from block sample KEEP + i*P + p
  function integer source;
    input integer i;
    input integer p;
    integer x;
    begin
      x = KEEP + i * P + p;
      source = ((x / ROW) % SLOTS) * ROW + x % ROW;
    end
  endfunction

  wire [10*WORD_W-1:0] words;

  genvar i;
  genvar p;
  generate
    for (i = 0; i < 10; i = i + 1) begin : g_word
      for (p = 0; p < P; p = p + 1) begin : g_sample
        assign words[i*WORD_W+p*SAMPLE_W+:SAMPLE_W] = slot_reg[source(i, p)*SAMPLE_W+:SAMPLE_W];
      end
    end
  endgenerate

  // start on the first row after reset, word 0 three ticks later
  reg        armed_reg;
  reg        running_reg;
  reg  [1:0] wait_reg;
  reg  [3:0] phase_reg;

  wire       load_word = tick & running_reg;
  wire       load_first = tick & armed_reg & ~running_reg & (wait_reg == LAST_WAIT);

  always @(posedge clk) begin
    if (rst) begin
      armed_reg   <= 1'b0;
      running_reg <= 1'b0;
      wait_reg    <= 2'd0;
      phase_reg   <= 4'd0;
    end else if (tick) begin
      if (~armed_reg) begin
        armed_reg <= s_valid;
      end else if (~running_reg) begin
        wait_reg    <= wait_reg + 2'd1;
        running_reg <= wait_reg == LAST_WAIT;
      end
      if (load_word | load_first) phase_reg <= (phase_reg == 4'd9) ? 4'd0 : phase_reg + 4'd1;
    end
  end

  // block epoch from row 0
  reg [`DSC_EPOCH_W-1:0] row0_epoch_reg;

  always @(posedge clk) begin
    if (rst) row0_epoch_reg <= {`DSC_EPOCH_W{1'b0}};
    else if (take && s_row == 3'd0) row0_epoch_reg <= s_epoch;
  end

  // output word
  reg                    m_valid_reg;
  reg                    m_first_reg;
  reg [`DSC_EPOCH_W-1:0] m_epoch_reg;
  reg [      WORD_W-1:0] m_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      m_valid_reg <= 1'b0;
      m_first_reg <= 1'b0;
    end else if (tick) begin
      m_valid_reg <= load_word | load_first;
      m_first_reg <= (load_word | load_first) & (phase_reg == 4'd0);
    end
  end

  always @(posedge clk) begin
    if (load_word | load_first) m_data_reg <= words[phase_reg*WORD_W+:WORD_W];
  end

  always @(posedge clk) begin
    if (rst) m_epoch_reg <= {`DSC_EPOCH_W{1'b0}};
    else if ((load_word | load_first) && phase_reg == 4'd0) m_epoch_reg <= row0_epoch_reg;
  end

  assign m_valid = m_valid_reg;
  assign m_first = m_first_reg;
  assign m_epoch = m_epoch_reg;
  assign m_data  = m_data_reg;

endmodule
