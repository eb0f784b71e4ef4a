`include "dsc_defs.vh"

module dsc_mimo #(
    parameter P = 160
) (
    input                                   clk,
    input                                   rst,
    input                                   tick,
    input                                   s_cd_valid,
    input                                   s_cd_first,
    input  [              `DSC_EPOCH_W-1:0] s_cd_epoch,
    input  [             2*P*`DSC_CD_W-1:0] s_cd_x,
    input  [             2*P*`DSC_CD_W-1:0] s_cd_y,
    // the lower bits of every bus tap are below the multiplier width
    /* verilator lint_off UNUSEDSIGNAL */
    input  [2*`DSC_NUM_TAPS*`DSC_TAP_W-1:0] s_tap,
    /* verilator lint_on UNUSEDSIGNAL */
    output                                  m_eq_valid,
    output                                  m_eq_first,
    output [              `DSC_EPOCH_W-1:0] m_eq_epoch,
    output [               P*`DSC_EQ_W-1:0] m_eq_x,
    output [               P*`DSC_EQ_W-1:0] m_eq_y
);

  localparam SYMS = P / 2;
  localparam TAPS = 15;
  localparam HIST = TAPS - 1;
  localparam SW = `DSC_CD_W;
  localparam OW = `DSC_EQ_W;
  localparam BUS_W = `DSC_TAP_W;
  localparam TW = `DSC_MIMO_TAP_W;
  localparam DROP = BUS_W - TW;
  localparam NT = `DSC_NUM_TAPS;
  localparam SAMPLE_W = 3 * SW + 1;
  localparam TAP_W = 3 * TW + 2;
  localparam TAP_BITS = NT * TAP_W;
  localparam FILTER_BITS = TAPS * TAP_W;
  localparam WIN_BITS = TAPS * SAMPLE_W;
  localparam EXT = P + HIST - 1;
  localparam GROUP = 8;
  localparam GROUPS = (SYMS + GROUP - 1) / GROUP;
  localparam FIR_STAGES = 5;

  // history and input window; the last sample of a word is only history
  reg [2*HIST*SW-1:0] hist_x_reg;
  reg [2*HIST*SW-1:0] hist_y_reg;
  reg [EXT*SAMPLE_W-1:0] win_x_reg;
  reg [EXT*SAMPLE_W-1:0] win_y_reg;

  always @(posedge clk) begin
    if (rst) begin
      hist_x_reg <= {2 * HIST * SW{1'b0}};
      hist_y_reg <= {2 * HIST * SW{1'b0}};
    end else if (tick && s_cd_valid) begin
      hist_x_reg <= s_cd_x[2*P*SW-1-:2*HIST*SW];
      hist_y_reg <= s_cd_y[2*P*SW-1-:2*HIST*SW];
    end
  end

  // each window sample also carries re + im for the three-product multiply
  wire [2*EXT*SW-1:0] ext_x = {s_cd_x[2*(P-1)*SW-1:0], hist_x_reg};
  wire [2*EXT*SW-1:0] ext_y = {s_cd_y[2*(P-1)*SW-1:0], hist_y_reg};
  reg [EXT*SAMPLE_W-1:0] win_x_next;
  reg [EXT*SAMPLE_W-1:0] win_y_next;

  always @* begin : window_loop
    integer m;
    for (m = 0; m < EXT; m = m + 1) begin
      win_x_next[m*SAMPLE_W+:SAMPLE_W] = {
        {ext_x[(2*m+2)*SW-1], ext_x[(2*m+1)*SW+:SW]} + {ext_x[(2*m+1)*SW-1], ext_x[2*m*SW+:SW]},
        ext_x[2*m*SW+:2*SW]
      };
      win_y_next[m*SAMPLE_W+:SAMPLE_W] = {
        {ext_y[(2*m+2)*SW-1], ext_y[(2*m+1)*SW+:SW]} + {ext_y[(2*m+1)*SW-1], ext_y[2*m*SW+:SW]},
        ext_y[2*m*SW+:2*SW]
      };
    end
  end

  always @(posedge clk) begin
    if (tick) begin
      win_x_reg <= win_x_next;
      win_y_reg <= win_y_next;
    end
  end

  // tap broadcast, each tap as {re + im, im - re, re}
  reg [TAP_BITS-1:0] tap_next;
  reg [TAP_BITS-1:0] tap_reg;
  reg [TW-1:0] tap_re;
  reg [TW-1:0] tap_im;

  always @* begin : tap_loop
    integer i;
    for (i = 0; i < NT; i = i + 1) begin
      tap_re = s_tap[2*i*BUS_W+DROP+:TW];
      tap_im = s_tap[(2*i+1)*BUS_W+DROP+:TW];
      tap_next[i*TAP_W+:TAP_W] = {
        {tap_im[TW-1], tap_im} + {tap_re[TW-1], tap_re},
        {tap_im[TW-1], tap_im} - {tap_re[TW-1], tap_re},
        tap_re
      };
    end
  end

  always @(posedge clk) begin
    if (tick) tap_reg <= tap_next;
  end

  // sideband
  reg [FIR_STAGES:0] valid_reg;
  reg [FIR_STAGES:0] first_reg;
  reg [`DSC_EPOCH_W-1:0] epoch_reg[0:FIR_STAGES];

  always @(posedge clk) begin
    if (rst) valid_reg <= {FIR_STAGES + 1{1'b0}};
    else if (tick) valid_reg <= {valid_reg[FIR_STAGES-1:0], s_cd_valid};
  end

  always @(posedge clk) begin : sideband_loop
    integer s;
    if (rst) begin
      first_reg <= {FIR_STAGES + 1{1'b0}};
      for (s = 0; s <= FIR_STAGES; s = s + 1) epoch_reg[s] <= {`DSC_EPOCH_W{1'b0}};
    end else if (tick) begin
      first_reg <= {first_reg[FIR_STAGES-1:0], s_cd_first};
      epoch_reg[0] <= s_cd_epoch;
      for (s = 1; s <= FIR_STAGES; s = s + 1) epoch_reg[s] <= epoch_reg[s-1];
    end
  end

  assign m_eq_valid = valid_reg[FIR_STAGES];
  assign m_eq_first = first_reg[FIR_STAGES];
  assign m_eq_epoch = epoch_reg[FIR_STAGES];

  // output positions, taps replicated per group of positions for fan-out
  genvar grp;
  genvar k;
  genvar j;

  generate
    for (grp = 0; grp < GROUPS; grp = grp + 1) begin : g_group
      (* keep = "true" *) reg [TAP_BITS-1:0] tap_group_reg;

      always @(posedge clk) begin
        if (tick) tap_group_reg <= tap_reg;
      end

      for (k = grp * GROUP; k < (grp + 1) * GROUP && k < SYMS; k = k + 1) begin : g_pos
        wire [WIN_BITS-1:0] win_x;
        wire [WIN_BITS-1:0] win_y;

        // element j of the window is sample 2k - j of the word
        for (j = 0; j < TAPS; j = j + 1) begin : g_win
          assign win_x[j*SAMPLE_W+:SAMPLE_W] = win_x_reg[(2*k-j+HIST)*SAMPLE_W+:SAMPLE_W];
          assign win_y[j*SAMPLE_W+:SAMPLE_W] = win_y_reg[(2*k-j+HIST)*SAMPLE_W+:SAMPLE_W];
        end

        dsc_mimo_fir #(
            .TAPS(TAPS)
        ) u_fir_x (
            .clk    (clk),
            .tick   (tick),
            .s_win_x(win_x),
            .s_win_y(win_y),
            .s_tap_x(tap_group_reg[0*FILTER_BITS+:FILTER_BITS]),
            .s_tap_y(tap_group_reg[1*FILTER_BITS+:FILTER_BITS]),
            .m_out  (m_eq_x[2*k*OW+:2*OW])
        );

        dsc_mimo_fir #(
            .TAPS(TAPS)
        ) u_fir_y (
            .clk    (clk),
            .tick   (tick),
            .s_win_x(win_x),
            .s_win_y(win_y),
            .s_tap_x(tap_group_reg[2*FILTER_BITS+:FILTER_BITS]),
            .s_tap_y(tap_group_reg[3*FILTER_BITS+:FILTER_BITS]),
            .m_out  (m_eq_y[2*k*OW+:2*OW])
        );
      end
    end
  endgenerate

endmodule
