dsc_cd_framer.v
