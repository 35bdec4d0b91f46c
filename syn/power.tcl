foreach library [split [string trim $::env(POWER_LIBS)]] {
  read_liberty $library
}
read_verilog $::env(POWER_NETLIST)
link_design mk_emb
set ::env(DESIGN_NAME) mk_emb
set ::mk_before_placement 1
read_sdc $::env(POWER_SDC)
read_vcd -scope $::env(POWER_SCOPE) $::env(POWER_VCD)

# gated clock activity by gate, measured in the waveform
set gate_activity [dict create]
set handle [open $::env(POWER_GATES)]
while {[gets $handle line] >= 0} {
  dict set gate_activity [lindex $line 0] [lindex $line 1]
}
close $handle

# the netlist does not keep the behavioral gate's names, so each cell is matched through its wrapper
set gate_count 0
set gate_annotated 0
foreach cell [get_cells -hierarchical *] {
  if {![string match ICG* [get_property $cell ref_name]]} {
    continue
  }
  incr gate_count
  set name [string map {\\ "" / .} [get_full_name $cell]]
  regsub {\.u_cell$} $name "" gate
  if {![dict exists $gate_activity $gate]} {
    puts "clock gate without activity: $name"
    continue
  }
  incr gate_annotated
  set output [get_pins -of_objects $cell -filter "direction == output"]
  set_power_activity -pins $output -activity [dict get $gate_activity $gate] -duty 0.5
}
puts "clock gates $gate_count annotated $gate_annotated"
report_activity_annotation

# where the activity of every pin came from
set origins [dict create]
foreach pin [get_pins -hierarchical *] {
  dict incr origins [lindex [get_property $pin activity] 2]
}
dict for {origin count} $origins {
  puts "activity origin $origin $count"
}

report_power -digits 6
exit
