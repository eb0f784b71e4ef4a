read_verilog -I rtl/include rtl/dsc_cpr_atan_table.v rtl/dsc_cpr_atan.v rtl/dsc_cpr_vv.v
chparam -set SYMS 8 dsc_cpr_vv
prep -flatten -top dsc_cpr_vv
rename -top gold
design -stash gold
read_verilog -I build/mutants/M48/rtl/include build/mutants/M48/rtl/dsc_cpr_atan_table.v build/mutants/M48/rtl/dsc_cpr_atan.v build/mutants/M48/rtl/dsc_cpr_vv.v
chparam -set SYMS 8 dsc_cpr_vv
prep -flatten -top dsc_cpr_vv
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
