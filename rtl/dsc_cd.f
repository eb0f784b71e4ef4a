-f dsc_fft.f
dsc_ifft.v
dsc_cd_framer.v
dsc_cd_coef_lane.v
dsc_cd_coef.v
dsc_cmul.v
dsc_cd_hmul.v
dsc_cd_deframer.v
dsc_cd.v
