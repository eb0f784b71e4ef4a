module dsc_monitor_mul #(
    parameter A_W = 29,
    parameter B_W = 21
) (
    input                clk,
    input                rst,
    input                tick,
    input                start,
    input  [    A_W-1:0] s_a,
    input  [    B_W-1:0] s_b,
    output               done,
    output [A_W+B_W-1:0] m_product
);

  localparam STEP_W = $clog2(B_W + 1);
  localparam [STEP_W-1:0] LAST_STEP = B_W - 1;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_RUN = 2'd1;
  localparam [1:0] ST_DONE = 2'd2;

  reg [1:0] state_reg;
  reg [A_W-1:0] a_reg;
  reg [A_W+B_W-1:0] product_reg;
  reg [STEP_W-1:0] step_reg;

  // one bit of b per step: add a to the upper part and shift right, so the adder is A_W + 1 wide
  wire [      A_W:0] upper = {1'b0, product_reg[A_W+B_W-1:B_W]} +
      (product_reg[0] ? {1'b0, a_reg} : {(A_W + 1) {1'b0}});

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= ST_IDLE;
    end else if (tick) begin
      case (state_reg)
        ST_IDLE: state_reg <= start ? ST_RUN : ST_IDLE;
        ST_RUN:  state_reg <= (step_reg == LAST_STEP) ? ST_DONE : ST_RUN;
        default: state_reg <= start ? ST_RUN : ST_DONE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (tick) begin
      if (start) begin
        a_reg       <= s_a;
        product_reg <= {{A_W{1'b0}}, s_b};
        step_reg    <= {STEP_W{1'b0}};
      end else if (state_reg == ST_RUN) begin
        product_reg <= {upper, product_reg[B_W-1:1]};
        step_reg    <= step_reg + 1'b1;
      end
    end
  end

  assign done      = state_reg == ST_DONE;
  assign m_product = product_reg;

endmodule
