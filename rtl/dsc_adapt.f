dsc_adapt_sincos.v
dsc_adapt_err.v
dsc_cmul.v
dsc_adapt_grad.v
dsc_adapt_sing.v
dsc_adapt.v
