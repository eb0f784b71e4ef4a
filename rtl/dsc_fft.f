dsc_fft_round.v
dsc_fft_sdf.v
dsc_fft_side.v
dsc_fft_w8.v
dsc_cmul.v
dsc_fft_twiddle.v
dsc_fft_row_stage.v
dsc_fft_row.v
dsc_fft_stage.v
dsc_fft_seq.v
dsc_fft.v
