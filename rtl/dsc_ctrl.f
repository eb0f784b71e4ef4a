dsc_ctrl_commit.v
dsc_ctrl_cfg.v
dsc_ctrl.v
