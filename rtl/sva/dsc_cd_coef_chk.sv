module dsc_cd_coef_chk #(
    parameter STAGES = 12
) (
    input              clk,
    input              rst,
    input              tick,
    input              s_req_valid,
    input [       1:0] s_req_epoch,
    input              sel,
    input [       1:0] set_ready,
    input [       1:0] set_epoch_0,
    input [       1:0] set_epoch_1,
    input              c0_valid,
    input              c0_sel,
    input [       1:0] c0_epoch,
    input              c1_valid,
    input              c1_sel,
    input [       1:0] c1_epoch,
    input              seed,
    input [STAGES-1:0] stage
);

  // registers start from random values, so nothing is checked until a reset has been seen
  logic reset_seen;
  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  wire unchecked = rst || !reset_seen;

  wire [1:0] sel_epoch = sel ? set_epoch_1 : set_epoch_0;

  // every request is answered from a finished set of its own epoch
  request_names_ready_set :
  assert property (@(posedge clk) disable iff (unchecked)
      (tick && s_req_valid) |-> (set_ready[sel] && sel_epoch == s_req_epoch));

  // the set stays ready and keeps its epoch while the answer reads it
  wire [1:0] c0_set_epoch = c0_sel ? set_epoch_1 : set_epoch_0;
  wire [1:0] c1_set_epoch = c1_sel ? set_epoch_1 : set_epoch_0;

  set_held_for_row_terms :
  assert property (@(posedge clk) disable iff (unchecked)
      (tick && c0_valid) |-> (set_ready[c0_sel] && c0_set_epoch == c0_epoch));

  set_held_for_base_terms :
  assert property (@(posedge clk) disable iff (unchecked)
      (tick && c1_valid) |-> (set_ready[c1_sel] && c1_set_epoch == c1_epoch));

  // a new preparation seeds only after the previous one has written its last lanes
  preparations_do_not_overlap :
  assert property (@(posedge clk) disable iff (unchecked) seed |-> (stage[STAGES-1:4] == '0));

endmodule

bind dsc_cd_coef dsc_cd_coef_chk #(
    .STAGES(STAGES)
) u_dsc_cd_coef_chk (
    .clk        (clk),
    .rst        (rst),
    .tick       (tick),
    .s_req_valid(s_req_valid),
    .s_req_epoch(s_req_epoch),
    .sel        (sel),
    .set_ready  (set_ready_reg),
    .set_epoch_0(set_epoch_reg[0]),
    .set_epoch_1(set_epoch_reg[1]),
    .c0_valid   (c0_valid_reg),
    .c0_sel     (c0_sel_reg),
    .c0_epoch   (c0_epoch_reg),
    .c1_valid   (c1_valid_reg),
    .c1_sel     (c1_sel_reg),
    .c1_epoch   (c1_epoch_reg),
    .seed       (seed),
    .stage      (stage_reg)
);
