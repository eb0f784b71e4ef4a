# yosys -c syn/flops.tcl, with DSC_UNIT and DSC_PARAMS ("P=160 PH_DELAY=37") in the environment
set unit $::env(DSC_UNIT)
set params {}
foreach pair $::env(DSC_PARAMS) {
  lappend params -G $pair
}
set files [exec python3 scripts/filelist.py $unit]

yosys read_slang -I rtl/include --top $unit {*}$params {*}$files
yosys hierarchy -check -top $unit
yosys proc
yosys opt_clean

# flip-flop bits per module, arrays kept as memories
yosys stat -width -top $unit
