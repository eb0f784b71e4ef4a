[gold]
read_verilog -sv -I rtl/include rtl/dsc_demap_sym.v
prep -top dsc_demap_sym

[gate]
read_verilog -sv -I build/mutants/M33/rtl/include build/mutants/M33/rtl/dsc_demap_sym.v
prep -top dsc_demap_sym

[strategy sby]
use sby
depth 10
engine smtbmc bitwuzla
