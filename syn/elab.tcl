# yosys -c syn/elab.tcl, with DSC_P and DSC_N in the environment
set p $::env(DSC_P)
set n $::env(DSC_N)
set files [exec python3 scripts/filelist.py dsc_top]

yosys read_slang -I rtl/include --top dsc_top -G P=$p -G N=$n {*}$files
yosys hierarchy -check -top dsc_top
yosys proc
yosys opt_clean

# latches, loops, undriven and multiply driven nets
yosys select -assert-none {t:$dlatch t:$sr t:$dlatchsr}
yosys check -assert
