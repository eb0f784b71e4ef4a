dsc_cpr_atan_table.v
dsc_cpr_atan.v
dsc_timing.v
