module dsc_monitor_div #(
    parameter IN_W = 44,
    parameter K = 8,
    parameter OUT_W = 16
) (
    input              clk,
    input              rst,
    input              tick,
    input              start,
    input  [ IN_W-1:0] s_num,
    input  [ IN_W-1:0] s_den,
    output             done,
    output [OUT_W-1:0] m_quotient
);

  localparam OP_W = 24;
  localparam NUM_W = OP_W + K;
  localparam STEP_W = $clog2(NUM_W + 1);
  localparam SHIFT_W = $clog2(IN_W);
  localparam [STEP_W-1:0] LAST_STEP = NUM_W - 1;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_NORM = 3'd1;
  localparam [2:0] ST_SHIFT = 3'd2;
  localparam [2:0] ST_RUN = 3'd3;
  localparam [2:0] ST_DONE = 3'd4;

  // right shift that brings the larger operand below 2^24
  /* verilator lint_off UNUSEDSIGNAL */
  function [SHIFT_W-1:0] norm_shift;
    input [IN_W-1:0] value;
    integer bit_index;
    integer shift;
    begin
      shift = 0;
      for (bit_index = OP_W; bit_index < IN_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) shift = bit_index - OP_W + 1;
      end
      norm_shift = shift[SHIFT_W-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  reg  [        2:0] state_reg;
  reg  [   IN_W-1:0] num_reg;
  reg  [   IN_W-1:0] den_reg;
  reg  [SHIFT_W-1:0] shift_reg;
  reg  [  NUM_W-1:0] dividend_reg;
  reg  [   OP_W-1:0] remainder_reg;
  reg  [   OP_W-1:0] divisor_reg;
  reg  [  OUT_W-1:0] quotient_reg;
  reg                overflow_reg;
  reg  [ STEP_W-1:0] step_reg;

  // both shifted operands are below 2^24, so the upper bits are zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [   IN_W-1:0] num_shifted = num_reg >> shift_reg;
  wire [   IN_W-1:0] den_shifted = den_reg >> shift_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [     OP_W:0] trial = {remainder_reg, dividend_reg[NUM_W-1]};
  wire               fits = trial >= {1'b0, divisor_reg};
  // the remainder stays below the divisor, so its top bit is zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     OP_W:0] remainder_next = fits ? trial - {1'b0, divisor_reg} : trial;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= ST_IDLE;
    end else if (tick) begin
      case (state_reg)
        ST_IDLE:  state_reg <= start ? ST_NORM : ST_IDLE;
        ST_NORM:  state_reg <= ST_SHIFT;
        ST_SHIFT: state_reg <= ST_RUN;
        ST_RUN:   state_reg <= (step_reg == LAST_STEP) ? ST_DONE : ST_RUN;
        default:  state_reg <= start ? ST_NORM : ST_DONE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (tick) begin
      if (start) begin
        num_reg <= s_num;
        den_reg <= s_den;
      end

      if (state_reg == ST_NORM) begin
        shift_reg <= norm_shift(num_reg | den_reg);
      end

      if (state_reg == ST_SHIFT) begin
        dividend_reg  <= {num_shifted[OP_W-1:0], {K{1'b0}}};
        divisor_reg   <= den_shifted[OP_W-1:0];
        remainder_reg <= {OP_W{1'b0}};
        quotient_reg  <= {OUT_W{1'b0}};
        overflow_reg  <= 1'b0;
        step_reg      <= {STEP_W{1'b0}};
      end

      if (state_reg == ST_RUN) begin
        dividend_reg  <= {dividend_reg[NUM_W-2:0], 1'b0};
        remainder_reg <= remainder_next[OP_W-1:0];
        quotient_reg  <= {quotient_reg[OUT_W-2:0], fits};
        overflow_reg  <= overflow_reg | quotient_reg[OUT_W-1];
        step_reg      <= step_reg + 1'b1;
      end
    end
  end

  // a zero divisor or a quotient past OUT_W bits gives the limit
  wire limited = overflow_reg | (divisor_reg == {OP_W{1'b0}});

  assign done = state_reg == ST_DONE;
  assign m_quotient = limited ? {OUT_W{1'b1}} : quotient_reg;

endmodule
