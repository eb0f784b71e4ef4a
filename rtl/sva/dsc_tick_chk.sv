module dsc_tick_chk #(
    parameter NUM_UNITS = 2
) (
    input                 clk,
    input                 rst,
    input                 srst,
    input                 root_tick,
    input                 root_rst,
    input [NUM_UNITS-1:0] unit_tick,
    input [NUM_UNITS-1:0] unit_rst
);

  // no word is taken while the root is in reset
  root_tick_outside_reset :
  assert property (@(posedge clk) disable iff (rst) root_rst |-> !root_tick);

  // a unit never ticks in reset, and its copies agree
  unit_tick_outside_reset :
  assert property (@(posedge clk) disable iff (rst) (unit_tick & unit_rst) == '0);

  unit_copies_agree :
  assert property (@(posedge clk) disable iff (rst)
      (unit_tick == '0 || unit_tick == '1) && (unit_rst == '0 || unit_rst == '1));

  // every root tick reaches the units in the next cycle, and nothing else does
  unit_tick_follows_root :
  assert property (@(posedge clk) disable iff (rst) root_tick |=> (unit_tick == '1));

  no_unit_tick_without_root :
  assert property (@(posedge clk) disable iff (rst) !root_tick |=> (unit_tick == '0));

  // a reset request reaches the units two cycles later
  reset_reaches_units :
  assert property (@(posedge clk) (rst || srst) |-> ##2 (unit_rst == '1));

endmodule

bind dsc_tick dsc_tick_chk #(
    .NUM_UNITS(NUM_UNITS)
) u_dsc_tick_chk (
    .clk      (clk),
    .rst      (rst),
    .srst     (srst),
    .root_tick(root_tick),
    .root_rst (root_rst),
    .unit_tick(unit_tick),
    .unit_rst (unit_rst)
);
