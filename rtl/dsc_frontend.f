dsc_fe_field.v
dsc_fe_dc.v
dsc_fe_skew.v
dsc_fe_iq.v
dsc_fe_gain.v
dsc_fe_agc.v
dsc_fe_dot.v
dsc_fe_stat.v
dsc_fe_acc.v
dsc_fe_window.v
dsc_frontend.v
