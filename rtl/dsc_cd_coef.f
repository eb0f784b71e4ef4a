dsc_cd_coef.v
