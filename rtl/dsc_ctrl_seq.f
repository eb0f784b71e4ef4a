dsc_ctrl_seq.v
