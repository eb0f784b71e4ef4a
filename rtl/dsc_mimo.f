dsc_mimo_fir.v
dsc_mimo.v
