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
    input [       2:0] stage_valid,
    input [       2:0] stage_sel,
    input [       5:0] stage_epoch,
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

  // the set stays ready and keeps its epoch while the answer reads it, up to the
  // base terms of the inner lanes two ticks after the request stage
  genvar s;
  generate
    for (s = 0; s < 3; s = s + 1) begin : g_held
      wire [1:0] held_epoch = stage_sel[s] ? set_epoch_1 : set_epoch_0;

      set_held_while_read :
      assert property (@(posedge clk) disable iff (unchecked)
          (tick && stage_valid[s])
          |-> (set_ready[stage_sel[s]] && held_epoch == stage_epoch[2*s+:2]));
    end
  endgenerate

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
    .stage_valid(req_valid_reg[2:0]),
    .stage_sel  (req_sel_reg),
    .stage_epoch(req_epoch_reg[5:0]),
    .seed       (seed),
    .stage      (stage_reg)
);
