dsc_cpr_atan_table.v
dsc_cpr_atan.v
dsc_foe_sin.v
dsc_foe_angle.v
dsc_cmul.v
dsc_foe_rotate.v
dsc_cpr_vv.v
dsc_cpr_bps_trial.v
dsc_cpr_bps_rot.v
dsc_cpr_bps_min.v
dsc_cpr_bps_window.v
dsc_cpr_bps.v
dsc_cpr_gain.v
dsc_cpr_unwrap.v
dsc_cpr_slip.v
dsc_cpr.v
