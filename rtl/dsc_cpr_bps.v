`include "dsc_defs.vh"

module dsc_cpr_bps #(
    parameter SYMS = 80
) (
    input                         clk,
    input                         rst,
    input                         tick,
    input                         s_valid,
    input  [SYMS*2*`DSC_EQ_W-1:0] s_z,
    input  [                 8:0] s_level,
    input                         s_fine_valid,
    input  [SYMS*2*`DSC_EQ_W-1:0] s_fine_z,
    input  [                 8:0] s_fine_level,
    output [       SYMS/4*10-1:0] m_theta
);

  `include "dsc_cpr_bps_table.vh"

  localparam EW = `DSC_EQ_W;
  localparam NG = SYMS / 4;
  localparam HALF = `DSC_BPS_HALF;
  localparam COARSE = 16;
  localparam FINE = 8;
  localparam DIST_W = 11;
  localparam GROUP_W = 13;
  localparam WINDOW_W = GROUP_W + $clog2(2 * HALF + 1);
  localparam TW = BPS_TRIAL_W;
  localparam ENTRY_W = 3 * TW + 2;

  // conjugate of a coarse entry, pre-added for dsc_cmul
  function [ENTRY_W-1:0] conjugate;
    input [3:0] index;
    reg [2*TW-1:0] entry;
    reg signed [TW:0] cos_part;
    reg signed [TW:0] sin_part;
    begin
      entry = dsc_cpr_bps_coarse(index);
      cos_part = {entry[2*TW-1], entry[2*TW-1:TW]};
      sin_part = {entry[TW-1], entry[TW-1:0]};
      conjugate = {cos_part - sin_part, -sin_part - cos_part, entry[2*TW-1:TW]};
    end
  endfunction

  // levels of the word at the slicing stages
  wire [10:0] coarse_level3 = {2'b00, s_level} + {1'b0, s_level, 1'b0};
  reg [8:0] fine_level_reg[1:2];
  wire [10:0] fine_level3 = {2'b00, fine_level_reg[2]} + {1'b0, fine_level_reg[2], 1'b0};

  always @(posedge clk) begin
    if (tick) begin
      fine_level_reg[1] <= s_fine_level;
      fine_level_reg[2] <= fine_level_reg[1];
    end
  end

  // valid of the word at the trials, slicing and distances of both stages
  reg [3:1] coarse_valid_reg;
  reg [5:1] fine_valid_reg;

  always @(posedge clk) begin
    if (rst) begin
      coarse_valid_reg <= 3'd0;
      fine_valid_reg   <= 5'd0;
    end else if (tick) begin
      coarse_valid_reg <= {coarse_valid_reg[2:1], s_valid};
      fine_valid_reg   <= {fine_valid_reg[4:1], s_fine_valid};
    end
  end

  // coarse trials of every symbol
  wire [SYMS*COARSE*DIST_W-1:0] coarse_dist;

  genvar k;
  genvar i;
  generate
    for (k = 0; k < SYMS; k = k + 1) begin : g_coarse_sym
      reg [ 8:0] level_reg;
      reg [10:0] level3_reg;

      // Each symbol slices with its own copy of the level, which bounds the
      // fan-out to its own trials. keep stops synthesis merging the copies.
      (* keep *)
      always @(posedge clk) begin
        if (tick) begin
          level_reg  <= s_level;
          level3_reg <= coarse_level3;
        end
      end

      for (i = 0; i < COARSE; i = i + 1) begin : g_trial
        localparam [2*TW-1:0] ENTRY = dsc_cpr_bps_coarse(i);
        dsc_cpr_bps_trial #(
            .IN_W   (EW),
            .TRIAL_W(TW),
            .COS    (ENTRY[2*TW-1:TW]),
            .SIN    (ENTRY[TW-1:0])
        ) u_trial (
            .clk     (clk),
            .tick    (tick),
            .s_re    (s_z[2*k*EW+:EW]),
            .s_im    (s_z[(2*k+1)*EW+:EW]),
            .s_level (level_reg),
            .s_level3(level3_reg),
            .m_dist  (coarse_dist[(k*COARSE+i)*DIST_W+:DIST_W])
        );
      end
    end
  endgenerate

  // coarse window metrics of the middle word
  wire [NG*COARSE*WINDOW_W-1:0] coarse_window;

  /* verilator lint_off PINCONNECTEMPTY */
  dsc_cpr_bps_window #(
      .NG      (NG),
      .TRIALS  (COARSE),
      .HALF    (HALF),
      .SHARED  (0),
      .DIST_W  (DIST_W),
      .GROUP_W (GROUP_W),
      .WINDOW_W(WINDOW_W)
  ) u_coarse_window (
      .clk     (clk),
      .rst     (rst),
      .tick    (tick),
      .s_valid (coarse_valid_reg[3]),
      .s_dist  (coarse_dist),
      .s_winner({4 * NG{1'b0}}),
      .m_center(),
      .m_window(coarse_window)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // coarse winner of each group of the middle word
  wire [NG*4-1:0] winner;
  wire [ENTRY_W-1:0] winner_entry[0:NG-1];

  generate
    for (k = 0; k < NG; k = k + 1) begin : g_coarse_group
      wire [3:0] best;
      reg [3:0] winner_reg;
      reg [ENTRY_W-1:0] entry_reg;

      dsc_cpr_bps_min #(
          .COUNT(COARSE),
          .W    (WINDOW_W)
      ) u_min (
          .clk     (clk),
          .tick    (tick),
          .s_metric(coarse_window[k*COARSE*WINDOW_W+:COARSE*WINDOW_W]),
          .m_index (best)
      );

      // the table entry is registered here so that the rotation stage sees no lookup
      always @(posedge clk) begin
        if (tick) begin
          winner_reg <= best;
          entry_reg  <= conjugate(best);
        end
      end

      assign winner[4*k+:4]  = winner_reg;
      assign winner_entry[k] = entry_reg;
    end
  endgenerate

  // rotation to the winner, then the fine trials
  wire [SYMS*FINE*DIST_W-1:0] fine_dist;
  reg [NG*4-1:0] winner_d_reg[1:5];
  integer s;

  always @(posedge clk) begin
    if (tick) begin
      winner_d_reg[1] <= winner;
      for (s = 2; s <= 5; s = s + 1) winner_d_reg[s] <= winner_d_reg[s-1];
    end
  end

  generate
    for (k = 0; k < SYMS; k = k + 1) begin : g_fine_sym
      wire [ENTRY_W-1:0] entry = winner_entry[k/4];
      wire signed [10:0] turned_re;
      wire signed [10:0] turned_im;
      reg [8:0] level_reg;
      reg [10:0] level3_reg;

      (* keep *)
      always @(posedge clk) begin
        if (tick) begin
          level_reg  <= fine_level_reg[2];
          level3_reg <= fine_level3;
        end
      end

      dsc_cpr_bps_rot #(
          .TRIAL_W(TW)
      ) u_rot (
          .clk    (clk),
          .tick   (tick),
          .s_re   (s_fine_z[2*k*EW+:EW]),
          .s_im   (s_fine_z[(2*k+1)*EW+:EW]),
          .s_entry(entry),
          .m_re   (turned_re),
          .m_im   (turned_im)
      );

      for (i = 0; i < FINE; i = i + 1) begin : g_trial
        localparam [2*TW-1:0] ENTRY = dsc_cpr_bps_fine(i);
        dsc_cpr_bps_trial #(
            .IN_W   (11),
            .TRIAL_W(TW),
            .COS    (ENTRY[2*TW-1:TW]),
            .SIN    (ENTRY[TW-1:0])
        ) u_trial (
            .clk     (clk),
            .tick    (tick),
            .s_re    (turned_re),
            .s_im    (turned_im),
            .s_level (level_reg),
            .s_level3(level3_reg),
            .m_dist  (fine_dist[(k*FINE+i)*DIST_W+:DIST_W])
        );
      end
    end
  endgenerate

  // fine window metrics over the groups that share the coarse winner
  wire [NG*4-1:0] fine_center;
  wire [NG*FINE*WINDOW_W-1:0] fine_window;

  dsc_cpr_bps_window #(
      .NG      (NG),
      .TRIALS  (FINE),
      .HALF    (HALF),
      .SHARED  (1),
      .DIST_W  (DIST_W),
      .GROUP_W (GROUP_W),
      .WINDOW_W(WINDOW_W)
  ) u_fine_window (
      .clk     (clk),
      .rst     (rst),
      .tick    (tick),
      .s_valid (fine_valid_reg[5]),
      .s_dist  (fine_dist),
      .s_winner(winner_d_reg[5]),
      .m_center(fine_center),
      .m_window(fine_window)
  );

  generate
    for (k = 0; k < NG; k = k + 1) begin : g_fine_group
      wire [3:0] center = fine_center[4*k+:4];

      // coarse winner of the group and the one below it, for the fine offsets below zero
      reg [3:0] center_reg[1:3];
      reg [3:0] below_reg;
      reg [9:0] theta_reg;
      wire [2:0] best;

      always @(posedge clk) begin
        if (tick) begin
          center_reg[1] <= center;
          center_reg[2] <= center_reg[1];
          center_reg[3] <= center_reg[2];
          below_reg     <= center_reg[2] - 4'd1;
        end
      end

      dsc_cpr_bps_min #(
          .COUNT(FINE),
          .W    (WINDOW_W)
      ) u_min (
          .clk     (clk),
          .tick    (tick),
          .s_metric(fine_window[k*FINE*WINDOW_W+:FINE*WINDOW_W]),
          .m_index (best)
      );

      always @(posedge clk) begin
        if (tick) theta_reg <= {best[2] ? below_reg : center_reg[3], best, 3'b000};
      end

      assign m_theta[k*10+:10] = theta_reg;
    end
  endgenerate

endmodule
