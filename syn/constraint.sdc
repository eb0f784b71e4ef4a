current_design $::env(DESIGN_NAME)

# 400 MHz, in picoseconds
set clock_period 2500
set io_fraction 0.2

create_clock -name clk -period $clock_period [get_ports clk]

set data_inputs [all_inputs -no_clocks]
set_input_delay -max [expr {$clock_period * $io_fraction}] -clock clk $data_inputs
set_input_delay -min 0 -clock clk $data_inputs
set_output_delay -max [expr {$clock_period * $io_fraction}] -clock clk [all_outputs]
set_output_delay -min 0 -clock clk [all_outputs]
