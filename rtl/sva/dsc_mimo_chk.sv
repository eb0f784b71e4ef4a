`include "dsc_defs.vh"

// simulation only: the synthesis front end rejects concurrent assertions
`ifndef SYNTHESIS

bind dsc_mimo dsc_pipe_chk #(
    .LATENCY(6),
    .HOLD_W (2 + `DSC_EPOCH_W + 2 * P * `DSC_EQ_W)
) u_dsc_mimo_chk (
    .clk    (clk),
    .rst    (rst),
    .tick   (tick),
    .s_valid(s_cd_valid),
    .s_first(s_cd_first),
    .s_epoch(s_cd_epoch),
    .m_valid(m_eq_valid),
    .m_first(m_eq_first),
    .m_epoch(m_eq_epoch),
    .m_hold ({m_eq_valid, m_eq_first, m_eq_epoch, m_eq_x, m_eq_y})
);

`endif
