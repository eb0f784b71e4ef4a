`include "dsc_defs.vh"

module dsc_fft_row #(
    parameter LANES   = 256,
    parameter INVERSE = 0,
    parameter DATA_W  = 14,
    parameter OUT_W   = 14
) (
    input                                    clk,
    input      [3*(($clog2(LANES)+1)/2)-2:0] enable,
    input      [         2*LANES*DATA_W-1:0] s_data,
    output reg [          2*LANES*OUT_W-1:0] m_data
);

  localparam LOG2_LANES = $clog2(LANES);
  localparam ODD = LOG2_LANES % 2;
  localparam STAGES = (LOG2_LANES + 1) / 2;
  localparam LAST_W = (OUT_W < DATA_W) ? OUT_W : DATA_W;

  function integer stage_radix;
    input integer stage;
    begin
      stage_radix = (ODD == 1 && stage == 0) ? 2 : 4;
    end
  endfunction

  function integer stage_group;
    input integer stage;
    begin
      if (ODD == 1) stage_group = (stage == 0) ? LANES : LANES >> (2 * stage - 1);
      else stage_group = LANES >> (2 * stage);
    end
  endfunction

  // output index of element i after the last stage (digit reversal)
  function integer bin_of;
    input integer index;
    integer stage;
    integer weight;
    integer quarter;
    begin
      bin_of = 0;
      weight = 1;
      for (stage = 0; stage < STAGES; stage = stage + 1) begin
        quarter = stage_group(stage) / stage_radix(stage);
        bin_of  = bin_of + ((index / quarter) % stage_radix(stage)) * weight;
        weight  = weight * stage_radix(stage);
      end
    end
  endfunction

  genvar r;

  wire [2*LANES*DATA_W-1:0] stage_data[0:STAGES-1];
  wire [2*LANES*LAST_W-1:0] last_data;

  assign stage_data[0] = s_data;

  // three register columns per stage, two in the last
  generate
    for (r = 0; r < STAGES; r = r + 1) begin : g_stage
      localparam integer RADIX = stage_radix(r);
      localparam integer SHIFT = (INVERSE != 0 && RADIX == 2) ? 0 : 1;
      localparam integer STAGE_OUT_W = (r < STAGES - 1) ? DATA_W : LAST_W;
      localparam integer COLUMNS = (r < STAGES - 1) ? 3 : 2;

      wire [2*LANES*STAGE_OUT_W-1:0] data;

      dsc_fft_row_stage #(
          .LANES  (LANES),
          .RADIX  (RADIX),
          .GROUP  (stage_group(r)),
          .SHIFT  (SHIFT),
          .INVERSE(INVERSE),
          .IN_W   (DATA_W),
          .OUT_W  (STAGE_OUT_W)
      ) u_stage (
          .clk   (clk),
          .enable(enable[3*r+:COLUMNS]),
          .s_data(stage_data[r]),
          .m_data(data)
      );

      if (r < STAGES - 1) begin : g_next
        assign stage_data[r+1] = data;
      end
    end
  endgenerate

  assign last_data = g_stage[STAGES-1].data;

  // natural order
  function [LANES*LOG2_LANES-1:0] bin_order;
    input integer lanes;
    integer index;
    // a bin below LANES needs only the low LOG2_LANES bits
    /* verilator lint_off UNUSEDSIGNAL */
    integer bin_index;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      for (index = 0; index < lanes; index = index + 1) begin
        bin_index = bin_of(index);
        bin_order[index*LOG2_LANES+:LOG2_LANES] = bin_index[LOG2_LANES-1:0];
      end
    end
  endfunction

  localparam [LANES*LOG2_LANES-1:0] ORDER = bin_order(LANES);

  integer                     k;
  reg        [LOG2_LANES-1:0] bin;
  reg signed [    LAST_W-1:0] last_re;
  reg signed [    LAST_W-1:0] last_im;
  reg signed [     OUT_W-1:0] out_re;
  reg signed [     OUT_W-1:0] out_im;

  always @* begin
    m_data = {2 * LANES * OUT_W{1'b0}};
    for (k = 0; k < LANES; k = k + 1) begin
      bin = ORDER[k*LOG2_LANES+:LOG2_LANES];
      last_re = last_data[2*k*LAST_W+:LAST_W];
      last_im = last_data[(2*k+1)*LAST_W+:LAST_W];
      out_re = last_re;
      out_im = last_im;
      m_data[2*bin*OUT_W+:OUT_W] = out_re;
      m_data[(2*bin+1)*OUT_W+:OUT_W] = out_im;
    end
  end

endmodule
