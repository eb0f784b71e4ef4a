`include "dsc_defs.vh"

module dsc_tick #(
    parameter P = 160,
    parameter NUM_UNITS = 2
) (
    input                       clk,
    input                       rst,
    input                       srst,
    input                       s_adc_valid,
    input  [4*P*`DSC_ADC_W-1:0] s_adc_data,
    input                       root_first,
    input  [  `DSC_EPOCH_W-1:0] root_epoch,
    output                      root_tick,
    output                      root_rst,
    output [     NUM_UNITS-1:0] unit_tick,
    output [     NUM_UNITS-1:0] unit_rst,
    output                      m_adc_first,
    output [  `DSC_EPOCH_W-1:0] m_adc_epoch,
    output [4*P*`DSC_ADC_W-1:0] m_adc_data
);

  localparam ADC_BITS = 4 * P * `DSC_ADC_W;

  wire                rst_any = rst | srst;

  // root stage
  reg                 root_rst_reg;
  reg                 adc_valid_reg;
  reg  [ADC_BITS-1:0] adc_data_reg;

  always @(posedge clk) begin
    root_rst_reg  <= rst_any;
    adc_valid_reg <= s_adc_valid & ~rst_any;
  end

  always @(posedge clk) begin
    if (s_adc_valid) adc_data_reg <= s_adc_data;
  end

  // unit level, one register per unit so the enable trees stay separate
  (* keep = "true" *)reg [NUM_UNITS-1:0] tick_unit_reg;
  (* keep = "true" *)reg [NUM_UNITS-1:0] rst_unit_reg;
  reg [ ADC_BITS-1:0] data_unit_reg;

  always @(posedge clk) begin
    tick_unit_reg <= {NUM_UNITS{adc_valid_reg}};
    rst_unit_reg  <= {NUM_UNITS{root_rst_reg}};
  end

  always @(posedge clk) begin
    if (adc_valid_reg) data_unit_reg <= adc_data_reg;
  end

  assign root_tick   = adc_valid_reg;
  assign root_rst    = root_rst_reg;
  assign unit_tick   = tick_unit_reg;
  assign unit_rst    = rst_unit_reg;

  // dsc_ctrl registers the hop flags on the root tick, so they already line up with the unit tick
  assign m_adc_first = root_first;
  assign m_adc_epoch = root_epoch;
  assign m_adc_data  = data_unit_reg;

endmodule
