current_design $::env(DESIGN_NAME)

set clock_period 2500
set io_max [expr {$clock_period * 0.3}]
set io_min [expr {$clock_period * 0.02}]

create_clock -name clk -period $clock_period [get_ports clk]

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# qreqn is asynchronous and is timed only from the first synchronizer flop
set async_inputs [get_ports -quiet qreqn]
if {[llength $async_inputs] > 0} {
  set_false_path -from $async_inputs
}
