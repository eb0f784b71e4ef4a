[tasks]
prove_10_128 prove
prove_8_128 prove
cover_10_128 cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read -formal dsc_cd_framer.v dsc_cd_deframer.v
read -formal -sv dsc_cd_framing_formal.sv
prove_10_128: chparam -set P 10 -set N 128 dsc_cd_framing_formal
cover_10_128: chparam -set P 10 -set N 128 dsc_cd_framing_formal
prove_8_128: chparam -set P 8 -set N 128 dsc_cd_framing_formal
prep -top dsc_cd_framing_formal
techmap t:$shiftx
setundef -anyseq

[files]
../rtl/dsc_cd_framer.v
../rtl/dsc_cd_deframer.v
dsc_cd_framing_formal.sv
../rtl/include/dsc_defs.vh
../rtl/include/dsc_params.vh
