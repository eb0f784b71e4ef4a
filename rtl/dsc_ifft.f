-f dsc_fft.f
dsc_ifft.v
