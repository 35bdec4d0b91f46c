# liberty warnings: timing groups on output pins (suppressed by the platform too) and the extra
# non-unate XOR, XNOR and HA arcs that only the fast-corner SIMPLE library carries
suppress_msg 1212
suppress_msg 1111

# the macro views exist for one corner only, so the same files are read for both corners
suppress_msg 1140

set units {
  regs
  job_engine
  ctl_axi
  index_streamer
  port0/u_row_addr
  port0/u_rob
  port0/u_unpack
  port0/u_reduce
  port0/u_update_table
  port0/u_row_writer
  port1/u_row_addr
  port1/u_rob
  port1/u_unpack
  port1/u_reduce
  port1/u_update_table
  port1/u_row_writer
  out_writer
  power_ctrl
}

# libraries and design
define_corners slow fast
foreach library $::env(MK_SLOW_LIBS) {
  read_liberty -corner slow $library
}
foreach library $::env(MK_FAST_LIBS) {
  read_liberty -corner fast $library
}
read_verilog $::env(MK_NETLIST)
link_design $::env(MK_TOP)

set ::mk_before_placement 1
read_sdc $::env(MK_SDC)

proc report_time {value} {
  return [format %.1f $value]
}

# a module flattened into its parent keeps its path in the cell name, joined by dots
proc unit_of {name} {
  global units
  set name [string map {\\ {} . /} $name]
  foreach unit $units {
    if {[string match "$unit/*" $name]} {
      return $unit
    }
  }
  return top
}

# leaf cells and area per unit
set lib_area [dict create]
foreach unit [concat $units top] {
  set unit_cells($unit) {}
  set unit_area($unit) 0.0
}
foreach cell [get_cells -hierarchical -filter "is_hierarchical == 0" *] {
  set unit [unit_of [get_full_name $cell]]
  set reference [get_property $cell ref_name]
  if {![dict exists $lib_area $reference]} {
    set lib_cell [lindex [get_lib_cells */$reference] 0]
    if {$lib_cell eq ""} {
      puts "error no liberty cell $reference"
      exit 1
    }
    dict set lib_area $reference [get_property $lib_cell area]
  }
  lappend unit_cells($unit) $cell
  set unit_area($unit) [expr {$unit_area($unit) + [dict get $lib_area $reference]}]
}

puts "units [join [concat $units top] { }]"
foreach unit [concat $units top] {
  puts "unit $unit cells [llength $unit_cells($unit)] area [format %.1f $unit_area($unit)]"
}

# totals per corner, in picoseconds
foreach corner {slow fast} {
  set scene [sta::find_scene $corner]
  foreach check {setup hold} min_max {max min} {
    set worst [expr {[sta::worst_slack_scene $scene $min_max] * 1e12}]
    set total [expr {[sta::total_negative_slack_scene_cmd $scene $min_max] * 1e12}]
    puts "corner $corner $check wns [report_time [expr {min($worst, 0.0)}]] tns [report_time $total] worst [report_time $worst]"
  }
}

# worst path ending in each unit: setup at the slow corner, hold at the fast corner
proc report_path {corner check unit path_end} {
  set start [get_property $path_end startpoint]
  set points [get_property $path_end points]
  set levels 0
  foreach point $points {
    set pin [get_property $point pin]
    if {![get_property $pin is_port] && [get_property $pin direction] eq "output"} {
      incr levels
    }
  }
  if {![get_property $start is_port]} {
    incr levels -1
  }
  puts "path $corner $check $unit slack [report_time [get_property $path_end slack]] levels $levels\
start [get_full_name $start] end [get_full_name [get_property $path_end endpoint]]"
  foreach point $points {
    set pin [get_property $point pin]
    if {[get_property $pin is_port]} {
      set reference port
    } else {
      set reference [get_property [get_cells -of_objects $pin] ref_name]
    }
    puts "point [report_time [get_property $point arrival]] [get_full_name $pin] $reference"
  }
}

foreach {corner check min_max} {slow setup max fast hold min} {
  foreach unit [concat $units top] {
    set targets $unit_cells($unit)
    if {$unit eq "top"} {
      set targets [concat $targets [all_outputs]]
    }
    set path_ends {}
    if {[llength $targets] > 0} {
      set path_ends [find_timing_paths -to $targets -path_delay $min_max -scenes $corner \
        -group_path_count 1 -sort_by_slack]
    }
    if {[llength $path_ends] == 0} {
      puts "path $corner $check $unit none"
    } else {
      report_path $corner $check $unit [lindex $path_ends 0]
    }
  }
}
