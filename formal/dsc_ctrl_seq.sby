[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read -formal dsc_ctrl_seq.v
read -formal -sv dsc_ctrl_seq_formal.sv
prep -top dsc_ctrl_seq_formal

[files]
../rtl/dsc_ctrl_seq.v
dsc_ctrl_seq_formal.sv
../rtl/include/dsc_regs.vh
../rtl/include/dsc_defs.vh
../rtl/include/dsc_params.vh
