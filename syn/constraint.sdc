current_design $::env(DESIGN_NAME)

# 400 MHz, in picoseconds
set clock_period 2500
set io_fraction 0.2

create_clock -name clk -period $clock_period [get_ports clk]

# Port delays are taken from the clock pin of one of the unit's own registers.
# Every port of a unit faces a register of a neighbouring unit on the same
# tree, so once the clock is propagated the delays include its insertion
# delay instead of starting from an ideal edge.
set reference [lindex [all_registers -clock_pins] 0]
set reference_option [expr {[llength $reference] ? [list -reference_pin $reference] : {}}]

set data_inputs [all_inputs -no_clocks]
set_input_delay -max [expr {$clock_period * $io_fraction}] -clock clk {*}$reference_option $data_inputs
set_input_delay -min 0 -clock clk {*}$reference_option $data_inputs
set_output_delay -max [expr {$clock_period * $io_fraction}] -clock clk {*}$reference_option [all_outputs]
set_output_delay -min 0 -clock clk {*}$reference_option [all_outputs]
