dsc_cpr_atan_table.v
dsc_cpr_atan.v
dsc_foe_sin.v
dsc_foe_angle.v
dsc_cmul.v
dsc_foe_rotate.v
dsc_foe_power.v
dsc_foe_est.v
dsc_foe.v
