read_liberty $::env(LIB)
read_liberty $::env(SRAMLIB)
read_verilog $::env(NET)
link_design $::env(UNIT)
set ::env(DESIGN_NAME) $::env(UNIT)
source [file join [file dirname [info script]] constraint.sdc]

# The reset is one unbuffered net until the repair buffers it, so it is timed
# only after sizing.
set_false_path -from [get_ports i_rst_n]

report_worst_slack -max -digits 3
set path_end [lindex [find_timing_paths -path_delay max -sort_by_slack] 0]
puts "worst path [get_full_name [get_property $path_end startpoint]]\
  [get_full_name [get_property $path_end endpoint]]"
puts "instances [llength [get_cells *]]"
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 -digits 3

# PORT CLASSES
# The classes are read on this netlist, before buffering and sizing. The
# repair adds buffers, resizes and clones gates, which does not change whether
# a logic cell lies between a port and the registers.
# A bus is logic when a cell other than a buffer, tie cell, flop, latch or SRAM
# macro lies between one of its bits and the unit's registers. The cones stop
# at the registers, and the unit itself shows up in them with an empty name.
# Each line also gives the port's budget and its minimum delay, the hold time
# of an output or the earliest change of an input, as the SDC sets them.
set buses {}
foreach port [concat [all_inputs -no_clocks] [all_outputs]] {
  regsub {\[[0-9]+\]$} [get_full_name $port] "" name
  if {$name ne "i_rst_n"} {
    dict lappend buses $name $port
  }
}
set out [open $::env(PORTS) w]
dict for {name ports} $buses {
  set direction [get_property [lindex $ports 0] direction]
  if {$direction eq "input"} {
    set cells [get_fanout -from $ports -flat -only_cells]
  } else {
    set cells [get_fanin -to $ports -flat -only_cells]
  }
  set class plain
  foreach cell $cells {
    set ref [get_property $cell ref_name]
    if {[get_full_name $cell] ne "" && ![regexp {^(sg13g2_(s?df|dl|buf_|tie)|RM_IHPSG13)} $ref]} {
      set class logic
      break
    }
  }
  set budget [expr {$clk_period - $io_max_delay}]
  if {[dict exists $unit_budgets $name]} {
    set budget [dict get $unit_budgets $name]
  }
  set minimum [expr {$direction eq "input" ? $input_min_delay : $output_min_hold}]
  if {[dict exists $unit_min_delays $name]} {
    set minimum [dict get $unit_min_delays $name]
  }
  puts $out "$::env(UNIT) $direction $name $class $budget $minimum"
}
close $out
