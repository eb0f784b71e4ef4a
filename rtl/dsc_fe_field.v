`include "dsc_defs.vh"

module dsc_fe_field #(
    parameter W = 1
) (
    input                     clk,
    input                     rst,
    input                     tick,
    input                     s_valid,
    input                     s_first,
    input  [`DSC_EPOCH_W-1:0] s_epoch,
    input  [           W-1:0] cfg,
    output                    load,
    output [           W-1:0] field
);

  reg  [`DSC_EPOCH_W-1:0] epoch_reg;
  reg  [           W-1:0] field_reg;

  // the loading word itself is processed with the new fields
  wire                    change = s_valid & s_first & (s_epoch != epoch_reg);

  assign load  = tick & change;
  assign field = change ? cfg : field_reg;

  always @(posedge clk) begin
    if (rst) begin
      epoch_reg <= {`DSC_EPOCH_W{1'b0}};
      field_reg <= cfg;
    end else if (load) begin
      epoch_reg <= s_epoch;
      field_reg <= cfg;
    end
  end

endmodule
