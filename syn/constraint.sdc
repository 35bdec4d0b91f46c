current_design $::env(DESIGN_NAME)

# the flow reads the clock period for ABC from the clk_period line
set clk_period 2500
set io_max [expr {$clk_period * 0.3}]
set io_min [expr {$clk_period * 0.02}]

create_clock -name clk -period $clk_period [get_ports clk]

# A unit laid out alone meets, at its ports, flops of the block that hang on the same clock tree.
# Where syn/config.mk gives the tree's insertion delay for the unit (MK_PORT_LATENCY, ps), the
# port delays are taken against a virtual clock that carries that delay as source latency, and
# the unit's own clock carries it as ideal latency until clock-tree synthesis replaces it with
# the latency of the tree it builds. Without it the port delays are taken against clk itself.
set port_clock clk
if {[info exists ::env(MK_PORT_LATENCY)] && $::env(MK_PORT_LATENCY) ne ""} {
  create_clock -name port_clk -period $clk_period
  set_clock_latency -source $::env(MK_PORT_LATENCY) [get_clocks port_clk]
  set_clock_latency $::env(MK_PORT_LATENCY) [get_clocks clk]
  set port_clock port_clk
}

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock $port_clock $data_inputs
set_input_delay -min $io_min -clock $port_clock $data_inputs
set_output_delay -max $io_max -clock $port_clock [all_outputs]
set_output_delay -min $io_min -clock $port_clock [all_outputs]

# qreqn is asynchronous and is timed only from the first synchronizer flop
set async_inputs [get_ports -quiet qreqn]
if {[llength $async_inputs] > 0} {
  set_false_path -from $async_inputs
}

# The reset net has no buffer tree before placement, so its ideal-wire fanout of every control
# flop would dominate the report. The timing step sets mk_before_placement to leave rst_n
# untimed, and the layout stages, which buffer it, time it like any other input.
if {[info exists ::mk_before_placement] && $::mk_before_placement} {
  set_false_path -from [get_ports rst_n]
}
