dsc_cd_deframer.v
