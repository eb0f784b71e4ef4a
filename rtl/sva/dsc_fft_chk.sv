bind dsc_fft dsc_transform_chk #(
    .N      (N),
    .OUT_W  (OUT_W),
    .TAG_W  (TAG_W),
    .INVERSE(0)
) u_dsc_fft_chk (
    .clk    (clk),
    .rst    (rst),
    .tick   (tick),
    .s_valid(s_valid),
    .s_tag  (s_tag),
    .m_valid(m_valid),
    .m_row  (m_row),
    .m_tag  (m_tag),
    .m_data (m_data)
);
