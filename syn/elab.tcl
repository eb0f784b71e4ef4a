# yosys -c syn/elab.tcl, with DSC_P and DSC_N in the environment
yosys -import

set p $::env(DSC_P)
set n $::env(DSC_N)
set files [exec python3 scripts/filelist.py dsc_top]

read_slang -I rtl/include --top dsc_top -G P=$p -G N=$n {*}$files
hierarchy -check -top dsc_top
proc
opt_clean

# latches, loops, undriven and multiply driven nets
select -assert-none t:$dlatch t:$sr t:$dlatchsr
check -assert
