`include "dsc_defs.vh"

module dsc_fe_window (
    input             clk,
    input             rst,
    input             tick,
    input             s_valid,
    input             restart,
    input  [     4:0] window,
    input  [    25:0] s_x_ii,
    input  [    25:0] s_x_qq,
    input  [    25:0] s_x_iq,
    input  [    25:0] s_y_ii,
    input  [    25:0] s_y_qq,
    input  [    25:0] s_y_iq,
    input  [    15:0] s_power_x,
    input  [    15:0] s_power_y,
    output [32*8-1:0] m_stat,
    output            m_done
);

  localparam STAT_W = 26;
  localparam STAT_ACC_W = 57;
  localparam POWER_ACC_W = 48;
  localparam COUNT_W = 31;

  // window position
  reg  [COUNT_W-1:0] count_reg;
  wire [COUNT_W-1:0] last_index = ~({COUNT_W{1'b1}} << window);
  wire [COUNT_W-1:0] index = restart ? {COUNT_W{1'b0}} : count_reg;
  wire               start = (index == {COUNT_W{1'b0}});
  wire               last = (index == last_index);
  wire               enable = tick & s_valid;
  reg                done_reg;
  reg  [        4:0] shift_reg;

  always @(posedge clk) begin
    if (rst) begin
      count_reg <= {COUNT_W{1'b0}};
      done_reg  <= 1'b0;
    end else if (tick) begin
      if (s_valid) count_reg <= last ? {COUNT_W{1'b0}} : index + 1'b1;
      done_reg <= s_valid & last;
    end
  end

  always @(posedge clk) begin
    if (tick) shift_reg <= window;
  end

  // accumulators
  wire [ STAT_ACC_W-1:0] sum_x_ii;
  wire [ STAT_ACC_W-1:0] sum_x_qq;
  wire [ STAT_ACC_W-1:0] sum_x_iq;
  wire [ STAT_ACC_W-1:0] sum_y_ii;
  wire [ STAT_ACC_W-1:0] sum_y_qq;
  wire [ STAT_ACC_W-1:0] sum_y_iq;
  wire [POWER_ACC_W-1:0] sum_power_x;
  wire [POWER_ACC_W-1:0] sum_power_y;

  dsc_fe_acc #(
      .IN_W (STAT_W),
      .ACC_W(STAT_ACC_W),
      .LO_W (28)
  ) u_acc_x_ii (
      .clk    (clk),
      .rst    (rst),
      .enable (enable),
      .start  (start),
      .s_value(s_x_ii),
      .m_sum  (sum_x_ii)
  );

  dsc_fe_acc #(
      .IN_W (STAT_W),
      .ACC_W(STAT_ACC_W),
      .LO_W (28)
  ) u_acc_x_qq (
      .clk    (clk),
      .rst    (rst),
      .enable (enable),
      .start  (start),
      .s_value(s_x_qq),
      .m_sum  (sum_x_qq)
  );

  dsc_fe_acc #(
      .IN_W (STAT_W),
      .ACC_W(STAT_ACC_W),
      .LO_W (28)
  ) u_acc_x_iq (
      .clk    (clk),
      .rst    (rst),
      .enable (enable),
      .start  (start),
      .s_value(s_x_iq),
      .m_sum  (sum_x_iq)
  );

  dsc_fe_acc #(
      .IN_W (STAT_W),
      .ACC_W(STAT_ACC_W),
      .LO_W (28)
  ) u_acc_y_ii (
      .clk    (clk),
      .rst    (rst),
      .enable (enable),
      .start  (start),
      .s_value(s_y_ii),
      .m_sum  (sum_y_ii)
  );

  dsc_fe_acc #(
      .IN_W (STAT_W),
      .ACC_W(STAT_ACC_W),
      .LO_W (28)
  ) u_acc_y_qq (
      .clk    (clk),
      .rst    (rst),
      .enable (enable),
      .start  (start),
      .s_value(s_y_qq),
      .m_sum  (sum_y_qq)
  );

  dsc_fe_acc #(
      .IN_W (STAT_W),
      .ACC_W(STAT_ACC_W),
      .LO_W (28)
  ) u_acc_y_iq (
      .clk    (clk),
      .rst    (rst),
      .enable (enable),
      .start  (start),
      .s_value(s_y_iq),
      .m_sum  (sum_y_iq)
  );

  dsc_fe_acc #(
      .IN_W (17),
      .ACC_W(POWER_ACC_W),
      .LO_W (24)
  ) u_acc_power_x (
      .clk    (clk),
      .rst    (rst),
      .enable (enable),
      .start  (start),
      .s_value({1'b0, s_power_x}),
      .m_sum  (sum_power_x)
  );

  dsc_fe_acc #(
      .IN_W (17),
      .ACC_W(POWER_ACC_W),
      .LO_W (24)
  ) u_acc_power_y (
      .clk    (clk),
      .rst    (rst),
      .enable (enable),
      .start  (start),
      .s_value({1'b0, s_power_y}),
      .m_sum  (sum_power_y)
  );

  // status registers, the per-word mean of the window
  reg [31:0] x_ii_reg;
  reg [31:0] x_qq_reg;
  reg [31:0] x_iq_reg;
  reg [31:0] y_ii_reg;
  reg [31:0] y_qq_reg;
  reg [31:0] y_iq_reg;
  reg [15:0] count_out_reg;
  reg [31:0] power_reg;
  reg        event_reg;

  always @(posedge clk) begin
    if (rst) begin
      x_ii_reg      <= 32'd0;
      x_qq_reg      <= 32'd0;
      x_iq_reg      <= 32'd0;
      y_ii_reg      <= 32'd0;
      y_qq_reg      <= 32'd0;
      y_iq_reg      <= 32'd0;
      count_out_reg <= 16'd0;
      power_reg     <= 32'd0;
    end else if (tick && done_reg) begin
      x_ii_reg      <= mean_stat(sum_x_ii, shift_reg);
      x_qq_reg      <= mean_stat(sum_x_qq, shift_reg);
      x_iq_reg      <= mean_stat(sum_x_iq, shift_reg);
      y_ii_reg      <= mean_stat(sum_y_ii, shift_reg);
      y_qq_reg      <= mean_stat(sum_y_qq, shift_reg);
      y_iq_reg      <= mean_stat(sum_y_iq, shift_reg);
      count_out_reg <= count_out_reg + 1'b1;
      power_reg     <= {mean_power(sum_power_y, shift_reg), mean_power(sum_power_x, shift_reg)};
    end
  end

  // pulse in the cycle after the tick that writes the registers
  always @(posedge clk) begin
    if (rst) event_reg <= 1'b0;
    else event_reg <= tick & done_reg;
  end

  assign m_stat = {
    power_reg, 16'd0, count_out_reg, y_iq_reg, y_qq_reg, y_ii_reg, x_iq_reg, x_qq_reg, x_ii_reg
  };
  assign m_done = event_reg;

  // the mean of a window always fits, so the upper bits only repeat the sign
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [31:0] mean_stat;
    input [STAT_ACC_W-1:0] sum;
    input [4:0] shift;
    reg [STAT_ACC_W-1:0] shifted;
    begin
      shifted   = $signed(sum) >>> shift;
      mean_stat = shifted[31:0];
    end
  endfunction

  function automatic [15:0] mean_power;
    input [POWER_ACC_W-1:0] sum;
    input [4:0] shift;
    reg [POWER_ACC_W-1:0] shifted;
    begin
      shifted    = sum >> shift;
      mean_power = shifted[15:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
