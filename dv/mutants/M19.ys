read_verilog -I rtl/include rtl/dsc_adapt_sincos.v rtl/dsc_adapt_err.v rtl/dsc_cmul.v rtl/dsc_adapt_grad.v rtl/dsc_adapt_sing.v rtl/dsc_adapt.v
chparam -set P 16 dsc_adapt
prep -flatten -top dsc_adapt
rename -top gold
design -stash gold
read_verilog -I build/mutants/M19/rtl/include build/mutants/M19/rtl/dsc_adapt_sincos.v build/mutants/M19/rtl/dsc_adapt_err.v build/mutants/M19/rtl/dsc_cmul.v build/mutants/M19/rtl/dsc_adapt_grad.v build/mutants/M19/rtl/dsc_adapt_sing.v build/mutants/M19/rtl/dsc_adapt.v
chparam -set P 16 dsc_adapt
prep -flatten -top dsc_adapt
rename -top gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
memory_map
opt_clean
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct
equiv_status -assert
