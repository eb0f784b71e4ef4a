dsc_cmul.v
dsc_mimo_fir.v
dsc_mimo.v
