`include "dsc_defs.vh"

module dsc_fft #(
    parameter N       = 2048,
    parameter IN_W    = 10,
    parameter OUT_W   = 14,
    parameter TAG_W   = 4,
    parameter INVERSE = 0
) (
    input                      clk,
    input                      rst,
    input                      tick,
    input                      s_valid,
    input  [        TAG_W-1:0] s_tag,
    input  [ 2*(N/8)*IN_W-1:0] s_data,
    output                     m_valid,
    output [              2:0] m_row,
    output [        TAG_W-1:0] m_tag,
    output [2*(N/8)*OUT_W-1:0] m_data
);

  localparam LANES = N / 8;
  localparam SIDE_W = TAG_W + 1;
  localparam STAGES = 6;

  // stage kinds are numbered in forward order as in dsc_fft_stage, and the inverse runs the
  // chain backwards
  localparam STAGE_TWIDDLE = 4;

  // the forward transform carries one fraction bit from the input on
  localparam HEAD_W = INVERSE ? IN_W : IN_W + 1;

  function integer stage_kind;
    input integer slot;
    begin
      stage_kind = INVERSE ? STAGES - 1 - slot : slot;
    end
  endfunction

  // component width ahead of slot `slot`; each column stage adds a bit, and the
  // forward twiddle drops the fraction bit again
  function integer stage_width;
    input integer slot;
    begin
      if (INVERSE) stage_width = (slot < 2) ? HEAD_W : HEAD_W + slot - 2;
      else if (slot < STAGE_TWIDDLE + 1) stage_width = HEAD_W + slot;
      else if (slot == STAGE_TWIDDLE + 1) stage_width = IN_W + 4;
      else stage_width = OUT_W;
    end
  endfunction

  // row count and block tag
  wire [      2:0] count;
  wire             primed;
  wire [TAG_W-1:0] emit_tag;

  dsc_fft_seq #(
      .TAG_W(TAG_W)
  ) u_seq (
      .clk     (clk),
      .rst     (rst),
      .tick    (tick),
      .s_valid (s_valid),
      .s_tag   (s_tag),
      .m_seq   (count),
      .m_primed(primed),
      .m_tag   (emit_tag)
  );

  reg [2*LANES*HEAD_W-1:0] head;

  generate
    if (INVERSE) begin : g_plain
      always @* head = s_data;
    end else begin : g_fraction
      integer k;

      always @* begin
        for (k = 0; k < 2 * LANES; k = k + 1) head[k*HEAD_W+:HEAD_W] = {s_data[k*IN_W+:IN_W], 1'b0};
      end
    end
  endgenerate

  genvar slot;
  generate
    for (slot = 0; slot < STAGES; slot = slot + 1) begin : g_stage
      localparam KIND = stage_kind(slot);
      localparam STAGE_IN_W = stage_width(slot);
      localparam STAGE_OUT_W = stage_width(slot + 1);
      // the forward transform drops the primed flag where it gates the twiddle
      localparam STAGE_SIDE_W = (!INVERSE && KIND >= STAGE_TWIDDLE) ? TAG_W : SIDE_W;

      wire                           in_valid;
      wire [                    2:0] in_seq;
      wire [       STAGE_SIDE_W-1:0] in_side;
      wire [ 2*LANES*STAGE_IN_W-1:0] in_data;
      wire                           valid;
      wire [                    2:0] seq;
      wire [       STAGE_SIDE_W-1:0] side;
      wire [2*LANES*STAGE_OUT_W-1:0] data;

      if (slot == 0) begin : g_head
        assign in_valid = s_valid;
        assign in_seq   = count;
        assign in_side  = {emit_tag, primed};
        assign in_data  = head;
      end else if (KIND == STAGE_TWIDDLE && !INVERSE) begin : g_primed
        // only rows of blocks that started after reset go on to the twiddle
        assign in_valid = g_stage[slot-1].valid & g_stage[slot-1].side[0];
        assign in_seq   = g_stage[slot-1].seq;
        assign in_side  = g_stage[slot-1].side[SIDE_W-1:1];
        assign in_data  = g_stage[slot-1].data;
      end else begin : g_chain
        assign in_valid = g_stage[slot-1].valid;
        assign in_seq   = g_stage[slot-1].seq;
        assign in_side  = g_stage[slot-1].side;
        assign in_data  = g_stage[slot-1].data;
      end

      dsc_fft_stage #(
          .N      (N),
          .KIND   (KIND),
          .IN_W   (STAGE_IN_W),
          .OUT_W  (STAGE_OUT_W),
          .INVERSE(INVERSE),
          .SIDE_W (STAGE_SIDE_W)
      ) u_stage (
          .clk    (clk),
          .rst    (rst),
          .tick   (tick),
          .s_valid(in_valid),
          .s_seq  (in_seq),
          .s_side (in_side),
          .s_data (in_data),
          .m_valid(valid),
          .m_seq  (seq),
          .m_side (side),
          .m_data (data)
      );
    end
  endgenerate

  wire             last_valid = g_stage[STAGES-1].valid;
  wire [      2:0] last_seq = g_stage[STAGES-1].seq;
  wire [TAG_W-1:0] last_tag = g_stage[STAGES-1].side[TAG_W+INVERSE-1:INVERSE];

  generate
    if (INVERSE) begin : g_scale
      // output scaling, only rows of blocks that started after reset
      localparam COL_W = IN_W + 4;
      localparam OUT_SHIFT = 4;

      wire                     last_primed = g_stage[STAGES-1].side[0];
      wire                     out_load = tick & last_valid & last_primed;
      reg                      valid_reg;
      reg  [              2:0] row_reg;
      reg  [        TAG_W-1:0] tag_reg;
      wire [2*LANES*OUT_W-1:0] scaled;
      reg  [2*LANES*OUT_W-1:0] out_reg;

      always @(posedge clk) begin
        if (rst) valid_reg <= 1'b0;
        else if (tick) valid_reg <= last_valid & last_primed;
      end

      always @(posedge clk) begin
        if (rst) begin
          row_reg <= 3'd0;
          tag_reg <= {TAG_W{1'b0}};
        end else if (out_load) begin
          row_reg <= last_seq;
          tag_reg <= last_tag;
        end
      end

      dsc_fft_round #(
          .COUNT   (2 * LANES),
          .IN_W    (COL_W),
          .SHIFT   (OUT_SHIFT),
          .OUT_W   (OUT_W),
          .SUBTRACT(0)
      ) u_round (
          .addend_a(g_stage[STAGES-1].data),
          .addend_b({(2 * LANES) {{COL_W{1'b0}}}}),
          .result  (scaled)
      );

      always @(posedge clk) begin
        if (out_load) out_reg <= scaled;
      end

      assign m_valid = valid_reg;
      assign m_row   = row_reg;
      assign m_tag   = tag_reg;
      assign m_data  = out_reg;
    end else begin : g_bit_reverse
      // rows leave in bit-reversed order
      assign m_valid = last_valid;
      assign m_row   = {last_seq[0], last_seq[1], last_seq[2]};
      assign m_tag   = last_tag;
      assign m_data  = g_stage[STAGES-1].data;
    end
  endgenerate

endmodule
