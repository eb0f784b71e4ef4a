dsc_cd_coef_lane.v
dsc_cd_coef.v
