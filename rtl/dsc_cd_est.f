dsc_cd_est.v
