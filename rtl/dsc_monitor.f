dsc_monitor.v
dsc_monitor_sym.v
dsc_monitor_tap.v
dsc_monitor_div.v
dsc_monitor_sqrt.v
dsc_monitor_mul.v
