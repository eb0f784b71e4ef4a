// flip-flops of the ASAP7 cells that the platform's dff.v leaves out, for
// simulation beside RTL in Verilator. The platform's models sample through a
// table and a delayed clock, and in a run of dsc_top an RTL register beside
// them acted on a cell output one edge early.

module DFFHQx4_ASAP7_75t_R (
    Q,
    D,
    CLK
);
  output reg Q;
  input D;
  input CLK;

  always @(posedge CLK) begin
    Q <= D;
  end
endmodule
