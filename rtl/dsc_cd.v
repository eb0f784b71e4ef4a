`include "dsc_defs.vh"

module dsc_cd #(
    parameter P = 160,
    parameter N = 2048
) (
    input                              clk,
    input                              rst,
    input                              tick,
    input                              s_fe_valid,
    input                              s_fe_first,
    input  [         `DSC_EPOCH_W-1:0] s_fe_epoch,
    input  [        2*P*`DSC_FE_W-1:0] s_fe_x,
    input  [        2*P*`DSC_FE_W-1:0] s_fe_y,
    input  [                     31:0] cfg_cd_value,
    input  [                     31:0] cfg_cd_scale,
    input  [                     31:0] cfg_cd_delta,
    output                             m_cd_valid,
    output                             m_cd_first,
    output [         `DSC_EPOCH_W-1:0] m_cd_epoch,
    output [        2*P*`DSC_CD_W-1:0] m_cd_x,
    output [        2*P*`DSC_CD_W-1:0] m_cd_y,
    output                             m_spec_valid,
    output [                      2:0] m_spec_row,
    output [         `DSC_EPOCH_W-1:0] m_spec_epoch,
    output [2*(N/8)*(`DSC_FE_W+4)-1:0] m_spec_x,
    output [2*(N/8)*(`DSC_FE_W+4)-1:0] m_spec_y,
    output                             m_fwd_valid,
    output [                      2:0] m_fwd_row,
    output [         `DSC_EPOCH_W-1:0] m_fwd_epoch,
    output [2*(N/8)*(`DSC_FE_W+4)-1:0] m_fwd_x,
    output [2*(N/8)*(`DSC_FE_W+4)-1:0] m_fwd_y
);

  // shared size header, not every size is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "dsc_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam FE_W = `DSC_FE_W;
  localparam SPEC_W = FE_W + 4;
  localparam COEF_W = 10;
  localparam TAG_W = 4;
  localparam EPOCH_W = `DSC_EPOCH_W;

  // forward transform latency, 7 + 3 per radix-4 row stage
  localparam ROW_STAGES = (LOG2ROW + 1) / 2;
  localparam FFT_LATENCY = 7 + 3 * ROW_STAGES;
  localparam COEF_LATENCY = 5;
  localparam REQ_DELAY = FFT_LATENCY - COEF_LATENCY;

  localparam [31:0] LATCH_PHASE = LATCH_POS;

  wire               take = tick & s_fe_valid;

  // word phase and coefficient loads
  reg  [        3:0] phase_reg;
  reg  [EPOCH_W-1:0] load_epoch_reg;

  wire               load = take & (phase_reg == LATCH_PHASE[3:0]) & (s_fe_epoch != load_epoch_reg);

  always @(posedge clk) begin
    if (rst) begin
      phase_reg      <= 4'd0;
      load_epoch_reg <= {EPOCH_W{1'b0}};
    end else if (take) begin
      phase_reg <= (phase_reg == 4'd9) ? 4'd0 : phase_reg + 4'd1;
      if (load) load_epoch_reg <= s_fe_epoch;
    end
  end

  // framers
  wire                  row_valid;
  wire [           2:0] row_index;
  wire [   EPOCH_W-1:0] row_epoch;
  wire [2*ROW*FE_W-1:0] row_x;
  wire [2*ROW*FE_W-1:0] row_y;

  // the y framer runs in step with x, so its sideband is only checked
  /* verilator lint_off UNUSEDSIGNAL */
  wire                  row_valid_y;
  wire [           2:0] row_index_y;
  wire [   EPOCH_W-1:0] row_epoch_y;
  /* verilator lint_on UNUSEDSIGNAL */

  dsc_cd_framer #(
      .P(P),
      .N(N),
      .W(FE_W)
  ) u_framer_x (
      .clk    (clk),
      .rst    (rst),
      .tick   (tick),
      .s_valid(s_fe_valid),
      .s_epoch(s_fe_epoch),
      .s_data (s_fe_x),
      .m_valid(row_valid),
      .m_row  (row_index),
      .m_epoch(row_epoch),
      .m_data (row_x)
  );

  dsc_cd_framer #(
      .P(P),
      .N(N),
      .W(FE_W)
  ) u_framer_y (
      .clk    (clk),
      .rst    (rst),
      .tick   (tick),
      .s_valid(s_fe_valid),
      .s_epoch(s_fe_epoch),
      .s_data (s_fe_y),
      .m_valid(row_valid_y),
      .m_row  (row_index_y),
      .m_epoch(row_epoch_y),
      .m_data (row_y)
  );

  // forward transforms
  wire [       TAG_W-1:0] row_tag = {{(TAG_W - EPOCH_W) {1'b0}}, row_epoch};

  wire                    spec_valid;
  wire [       TAG_W-1:0] spec_tag;
  wire [2*ROW*SPEC_W-1:0] spec_x;
  wire [2*ROW*SPEC_W-1:0] spec_y;

  wire [             2:0] spec_row;

  // the y sideband is compared with x in the checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire                    spec_valid_y;
  wire [             2:0] spec_row_y;
  wire [       TAG_W-1:0] spec_tag_y;
  /* verilator lint_on UNUSEDSIGNAL */

  dsc_fft #(
      .N    (N),
      .IN_W (FE_W),
      .OUT_W(SPEC_W),
      .TAG_W(TAG_W)
  ) u_fft_x (
      .clk    (clk),
      .rst    (rst),
      .tick   (tick),
      .s_valid(row_valid),
      .s_tag  (row_tag),
      .s_data (row_x),
      .m_valid(spec_valid),
      .m_row  (spec_row),
      .m_tag  (spec_tag),
      .m_data (spec_x)
  );

  dsc_fft #(
      .N    (N),
      .IN_W (FE_W),
      .OUT_W(SPEC_W),
      .TAG_W(TAG_W)
  ) u_fft_y (
      .clk    (clk),
      .rst    (rst),
      .tick   (tick),
      .s_valid(row_valid),
      .s_tag  (row_tag),
      .s_data (row_y),
      .m_valid(spec_valid_y),
      .m_row  (spec_row_y),
      .m_tag  (spec_tag_y),
      .m_data (spec_y)
  );

  // forward rows, as the H multiply takes them
  assign m_fwd_valid = spec_valid;
  assign m_fwd_row   = spec_row;
  assign m_fwd_epoch = spec_tag[EPOCH_W-1:0];
  assign m_fwd_x     = spec_x;
  assign m_fwd_y     = spec_y;

  // coefficient requests follow the framer rows by the forward latency
  reg [REQ_DELAY-1:0] req_valid_line;
  reg [REQ_DELAY*3-1:0] req_row_line;
  reg [REQ_DELAY*EPOCH_W-1:0] req_epoch_line;

  always @(posedge clk) begin
    if (rst) req_valid_line <= {REQ_DELAY{1'b0}};
    else if (tick) req_valid_line <= {req_valid_line[REQ_DELAY-2:0], row_valid};
  end

  always @(posedge clk) begin
    if (tick) begin
      req_row_line   <= {req_row_line[(REQ_DELAY-1)*3-1:0], row_index};
      req_epoch_line <= {req_epoch_line[(REQ_DELAY-1)*EPOCH_W-1:0], row_epoch};
    end
  end

  wire               line_valid = req_valid_line[REQ_DELAY-1];
  wire [        2:0] line_row = req_row_line[REQ_DELAY*3-1-:3];
  wire [EPOCH_W-1:0] line_epoch = req_epoch_line[REQ_DELAY*EPOCH_W-1-:EPOCH_W];

  // input row 7 of a block releases its bin row 0, rows 0 to 6 of the next block the rest
  reg                req_primed_reg;
  reg  [EPOCH_W-1:0] req_epoch_reg;

  wire               line_last = line_row == 3'd7;
  wire               req_valid = line_valid & (line_last | req_primed_reg);
  wire [        2:0] emission = line_last ? 3'd0 : line_row + 3'd1;
  wire [        2:0] req_row = {emission[0], emission[1], emission[2]};
  wire [EPOCH_W-1:0] req_epoch = line_last ? line_epoch : req_epoch_reg;

  always @(posedge clk) begin
    if (rst) req_primed_reg <= 1'b0;
    else if (tick & line_valid & line_last) req_primed_reg <= 1'b1;
  end

  always @(posedge clk) begin
    if (tick & line_valid & line_last) req_epoch_reg <= line_epoch;
  end

  // coefficient generator
  wire [2*ROW*COEF_W-1:0] coef;

  // valid, row and epoch of the answer are compared with the spectrum in the checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire                    coef_valid;
  wire [             2:0] coef_row;
  wire [     EPOCH_W-1:0] coef_epoch;
  /* verilator lint_on UNUSEDSIGNAL */

  dsc_cd_coef #(
      .P(P),
      .N(N)
  ) u_coef (
      .clk         (clk),
      .rst         (rst),
      .tick        (tick),
      .cfg_cd_value(cfg_cd_value),
      .cfg_cd_scale(cfg_cd_scale),
      .cfg_cd_delta(cfg_cd_delta),
      .s_load      (load),
      .s_load_epoch(s_fe_epoch),
      .s_start     (take & s_fe_first),
      .s_req_valid (req_valid),
      .s_req_row   (req_row),
      .s_req_epoch (req_epoch),
      .m_valid     (coef_valid),
      .m_row       (coef_row),
      .m_epoch     (coef_epoch),
      .m_coef      (coef)
  );

  // H_CD multiply
  wire                    comp_valid;
  wire [       TAG_W-1:0] comp_tag;
  wire [2*ROW*SPEC_W-1:0] comp_x;
  wire [2*ROW*SPEC_W-1:0] comp_y;

  /* verilator lint_off UNUSEDSIGNAL */
  wire                    comp_valid_y;
  wire [       TAG_W-1:0] comp_tag_y;
  /* verilator lint_on UNUSEDSIGNAL */

  dsc_cd_hmul #(
      .N    (N),
      .X_W  (SPEC_W),
      .C_W  (COEF_W),
      .TAG_W(TAG_W)
  ) u_hmul_x (
      .clk    (clk),
      .rst    (rst),
      .tick   (tick),
      .s_valid(spec_valid),
      .s_tag  (spec_tag),
      .s_data (spec_x),
      .s_coef (coef),
      .m_valid(comp_valid),
      .m_tag  (comp_tag),
      .m_data (comp_x)
  );

  dsc_cd_hmul #(
      .N    (N),
      .X_W  (SPEC_W),
      .C_W  (COEF_W),
      .TAG_W(TAG_W)
  ) u_hmul_y (
      .clk    (clk),
      .rst    (rst),
      .tick   (tick),
      .s_valid(spec_valid),
      .s_tag  (spec_tag),
      .s_data (spec_y),
      .s_coef (coef),
      .m_valid(comp_valid_y),
      .m_tag  (comp_tag_y),
      .m_data (comp_y)
  );

  // spectrum port, bin row delayed to match the multiply
  reg [2:0] comp_row_pipe_reg;
  reg [2:0] comp_row_reg;

  always @(posedge clk) begin
    if (tick) begin
      comp_row_pipe_reg <= spec_row;
      comp_row_reg      <= comp_row_pipe_reg;
    end
  end

  assign m_spec_valid = comp_valid;
  assign m_spec_row   = comp_row_reg;
  assign m_spec_epoch = comp_tag[EPOCH_W-1:0];
  assign m_spec_x     = comp_x;
  assign m_spec_y     = comp_y;

  // inverse transforms
  wire                  time_valid;
  wire [           2:0] time_row;
  // the tag carries the epoch in its low bits, the rest is zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     TAG_W-1:0] time_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [2*ROW*FE_W-1:0] time_x;
  wire [2*ROW*FE_W-1:0] time_y;

  /* verilator lint_off UNUSEDSIGNAL */
  wire                  time_valid_y;
  wire [           2:0] time_row_y;
  wire [     TAG_W-1:0] time_tag_y;
  /* verilator lint_on UNUSEDSIGNAL */

  dsc_ifft #(
      .N    (N),
      .IN_W (SPEC_W),
      .OUT_W(`DSC_CD_W),
      .TAG_W(TAG_W)
  ) u_ifft_x (
      .clk    (clk),
      .rst    (rst),
      .tick   (tick),
      .s_valid(comp_valid),
      .s_tag  (comp_tag),
      .s_data (comp_x),
      .m_valid(time_valid),
      .m_row  (time_row),
      .m_tag  (time_tag),
      .m_data (time_x)
  );

  dsc_ifft #(
      .N    (N),
      .IN_W (SPEC_W),
      .OUT_W(`DSC_CD_W),
      .TAG_W(TAG_W)
  ) u_ifft_y (
      .clk    (clk),
      .rst    (rst),
      .tick   (tick),
      .s_valid(comp_valid),
      .s_tag  (comp_tag),
      .s_data (comp_y),
      .m_valid(time_valid_y),
      .m_row  (time_row_y),
      .m_tag  (time_tag_y),
      .m_data (time_y)
  );

  // deframers
  /* verilator lint_off UNUSEDSIGNAL */
  wire               out_valid_y;
  wire               out_first_y;
  wire [EPOCH_W-1:0] out_epoch_y;
  /* verilator lint_on UNUSEDSIGNAL */

  dsc_cd_deframer #(
      .P(P),
      .N(N),
      .W(`DSC_CD_W)
  ) u_deframer_x (
      .clk    (clk),
      .rst    (rst),
      .tick   (tick),
      .s_valid(time_valid),
      .s_row  (time_row),
      .s_epoch(time_tag[EPOCH_W-1:0]),
      .s_data (time_x),
      .m_valid(m_cd_valid),
      .m_first(m_cd_first),
      .m_epoch(m_cd_epoch),
      .m_data (m_cd_x)
  );

  dsc_cd_deframer #(
      .P(P),
      .N(N),
      .W(`DSC_CD_W)
  ) u_deframer_y (
      .clk    (clk),
      .rst    (rst),
      .tick   (tick),
      .s_valid(time_valid),
      .s_row  (time_row),
      .s_epoch(time_tag[EPOCH_W-1:0]),
      .s_data (time_y),
      .m_valid(out_valid_y),
      .m_first(out_first_y),
      .m_epoch(out_epoch_y),
      .m_data (m_cd_y)
  );

endmodule
