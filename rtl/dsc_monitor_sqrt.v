module dsc_monitor_sqrt (
    input         clk,
    input         rst,
    input         tick,
    input         start,
    input  [31:0] s_value,
    output        done,
    output [15:0] m_root
);

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_RUN = 2'd1;
  localparam [1:0] ST_DONE = 2'd2;

  reg  [ 1:0] state_reg;
  reg  [31:0] value_reg;
  reg  [16:0] remainder_reg;
  reg  [15:0] root_reg;
  reg  [ 3:0] step_reg;

  // two bits of the value per step, restoring
  wire [18:0] partial = {remainder_reg, value_reg[31:30]};
  wire [18:0] trial = {1'b0, root_reg, 2'b01};
  wire        fits = partial >= trial;
  // the remainder stays below twice the root, so 17 bits hold it
  /* verilator lint_off UNUSEDSIGNAL */
  wire [18:0] remainder_next = fits ? partial - trial : partial;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= ST_IDLE;
    end else if (tick) begin
      case (state_reg)
        ST_IDLE: state_reg <= start ? ST_RUN : ST_IDLE;
        ST_RUN:  state_reg <= (step_reg == 4'd15) ? ST_DONE : ST_RUN;
        default: state_reg <= start ? ST_RUN : ST_DONE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (tick) begin
      if (start) begin
        value_reg     <= s_value;
        remainder_reg <= 17'd0;
        root_reg      <= 16'd0;
        step_reg      <= 4'd0;
      end else if (state_reg == ST_RUN) begin
        value_reg     <= {value_reg[29:0], 2'b00};
        remainder_reg <= remainder_next[16:0];
        root_reg      <= {root_reg[14:0], fits};
        step_reg      <= step_reg + 1'b1;
      end
    end
  end

  assign done   = state_reg == ST_DONE;
  assign m_root = root_reg;

endmodule
