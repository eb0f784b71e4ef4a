[gold]
read_verilog -sv -I rtl/include rtl/dsc_adapt_sincos.v rtl/dsc_cmul.v rtl/dsc_adapt_err.v
prep -top dsc_adapt_err
memory_map
opt_clean

[gate]
read_verilog -sv -I build/mutants/M39/rtl/include build/mutants/M39/rtl/dsc_adapt_sincos.v build/mutants/M39/rtl/dsc_cmul.v build/mutants/M39/rtl/dsc_adapt_err.v
prep -top dsc_adapt_err
memory_map
opt_clean

[strategy sby]
use sby
depth 10
engine smtbmc bitwuzla
