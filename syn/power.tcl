foreach library [split [string trim $::env(POWER_LIBS)]] {
  read_liberty $library
}
read_verilog $::env(POWER_NETLIST)
link_design $::env(POWER_TOP)

# A virtual clock sets the period that activities are given in. The clock input of the part is an
# ordinary input, because OpenSTA sets no activity on a clock port, and it takes the toggles of the
# unit's gated clock from the waveform.
create_clock -name clk -period $::env(POWER_PERIOD)

proc plain {name} {
  return [string map {\\ "" " " "" / .} $name]
}

# Named nets of the part and the leaf pins that drive them. A net driven from a part left out, or
# from an input, is annotated at its leaf loads instead.
set net_drivers [dict create]
foreach net [get_nets -hierarchical *] {
  set drivers [sta::net_driver_pins $net]
  if {![llength $drivers]} {
    set drivers [sta::net_load_pins $net]
  }
  if {[llength $drivers]} {
    dict set net_drivers [plain [get_full_name $net]] $drivers
  }
}
set input_ports [dict create]
foreach port [get_ports -filter "direction == input"] {
  dict set input_ports [plain [get_full_name $port]] $port
}
puts "nets with drivers [dict size $net_drivers], inputs [dict size $input_ports]"

foreach run [split [string trim $::env(POWER_RUNS)]] {
  regexp {^([^=]+)=(.*)$} $run -> label path
  puts "run $label begin"

  # Every driver of a net and every input whose name is a bit of the waveform takes that bit's
  # toggles per cycle. The rest is propagated by OpenSTA from these.
  set signals 0
  set matched 0
  set annotated [dict create]
  set handle [open $path]
  while {[gets $handle line] >= 0} {
    lassign $line name activity duty
    incr signals
    if {[dict exists $net_drivers $name]} {
      foreach pin [dict get $net_drivers $name] {
        set_power_activity -pins $pin -activity $activity -duty $duty
        dict set annotated $pin 1
      }
      incr matched
    } elseif {[dict exists $input_ports $name]} {
      set_power_activity -input_ports [dict get $input_ports $name] -activity $activity -duty $duty
      incr matched
    }
  }
  close $handle
  puts "nets matched $matched of $signals signals"

  report_power -digits 6

  puts "pins annotated [dict size $annotated] of [sta::network_leaf_pin_count]"
  puts "run $label end"
}

if {[file readable /proc/self/status]} {
  set status [open /proc/self/status]
  while {[gets $status line] >= 0} {
    if {[regexp {^VmHWM:\s+(\d+)} $line -> kilobytes]} {
      puts "peak memory [expr {$kilobytes * 1000}]"
    }
  }
  close $status
}
exit
