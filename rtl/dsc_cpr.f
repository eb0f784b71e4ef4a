dsc_cpr_atan_table.v
dsc_cpr_atan.v
dsc_foe_sin.v
dsc_foe_angle.v
dsc_foe_rotate.v
dsc_cpr_vv.v
dsc_cpr_unwrap.v
dsc_cpr_slip.v
dsc_cpr.v
