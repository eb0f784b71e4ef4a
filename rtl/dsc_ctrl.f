dsc_ctrl.v
