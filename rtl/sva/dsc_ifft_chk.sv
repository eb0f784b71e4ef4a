bind dsc_ifft dsc_transform_chk #(
    .N      (N),
    .OUT_W  (OUT_W),
    .TAG_W  (TAG_W),
    .INVERSE(1)
) u_dsc_ifft_chk (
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
