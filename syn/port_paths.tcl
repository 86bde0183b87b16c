read_liberty $::env(LIB)
read_liberty $::env(SRAMLIB)
read_verilog $::env(NET)
link_design $::env(UNIT)

# BUDGETS FROM THE SDC
set ::env(DESIGN_NAME) $::env(UNIT)
source [file join [file dirname [info script]] constraint.sdc]

# ZERO PORT DELAYS
# With no budget on either side, the slack to a port is the period less the
# time the unit needs on that port.
set period $clk_period
create_clock -name i_clk -period $period [get_ports i_clk]
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock i_clk 0.0 $data_inputs
set_output_delay -clock i_clk 0.0 [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.01 [all_outputs]
set_false_path -from [get_ports i_rst_n]

# CELL CLASSES
# Buffers count as wire, tie cells as constants, and flops, latches and the
# SRAM macro as registers.
proc cell_class {inst} {
  if {[get_full_name $inst] eq ""} {
    return none
  }
  set ref [get_property $inst ref_name]
  if {[regexp {^sg13g2_(s?df|dl|dhl|dll)} $ref] || [regexp {^RM_IHPSG13} $ref]} {
    return register
  }
  if {[regexp {^sg13g2_tie} $ref]} {
    return constant
  }
  if {[regexp {^sg13g2_buf_} $ref]} {
    return buffer
  }
  return logic
}

# Walks from the bits of a bus through buffers to the cells beyond, backward
# for an output and forward for an input.
proc bus_class {ports direction} {
  set class [expr {$direction eq "output" ? "constant" : "unused"}]
  set pins $ports
  set seen {}
  while {[llength $pins]} {
    if {$direction eq "output"} {
      set cells [get_fanin -to $pins -flat -only_cells -levels 1]
      set next output
    } else {
      set cells [get_fanout -from $pins -flat -only_cells -levels 1]
      set next input
    }
    set pins {}
    foreach inst $cells {
      set name [get_full_name $inst]
      if {[dict exists $seen $name]} {
        continue
      }
      dict set seen $name 1
      switch [cell_class $inst] {
        logic {
          return logic
        }
        register {
          set class register
        }
        buffer {
          set far [expr {$next eq "output" ? "input" : "output"}]
          lappend pins {*}[get_pins -of_objects $inst -filter "direction==$far"]
        }
      }
    }
  }
  return $class
}

proc bus_name {port} {
  regsub {\[[0-9]+\]$} [get_full_name $port] "" name
  return $name
}

# A bit that is unused or tied off reads a slack of zero, so it is skipped.
proc bit_has_path {port} {
  if {[get_property $port direction] eq "input"} {
    set cells [get_fanout -from $port -flat -only_cells -levels 1]
  } else {
    set cells [get_fanin -to $port -flat -only_cells -levels 1]
  }
  foreach inst $cells {
    if {[cell_class $inst] ni {none constant}} {
      return 1
    }
  }
  return 0
}

# Worst need over the bits of a bus, from the slack the last timing update left
# on its ports.
proc bus_need {ports} {
  upvar period period
  set worst ""
  foreach port $ports {
    if {![bit_has_path $port]} {
      continue
    }
    set slack [get_property $port slack_max]
    if {$slack eq "" || [string is double -strict $slack] == 0 || abs($slack) > 1e6} {
      continue
    }
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
  }
  if {$worst eq ""} {
    return "-"
  }
  return [format %.2f [expr {$period - $worst}]]
}

# GROUP PORTS INTO BUSES
set buses {}
foreach port [concat [get_ports -quiet i_*] [get_ports -quiet o_*]] {
  set name [bus_name $port]
  if {$name in {i_clk i_rst_n}} {
    continue
  }
  dict lappend buses $name $port
}

# CLASSIFY AND MEASURE
set classes {}
set needs {}
dict for {name ports} $buses {
  set direction [get_property [lindex $ports 0] direction]
  dict set classes $name [bus_class $ports $direction]
  dict set needs $name [bus_need $ports]
}

# PORT TO PORT
# The ports move to a virtual clock and the paths launched by the unit's own
# flops are cut, so an output's slack is left to its paths from the inputs.
create_clock -name port_clk -period $period
set_input_delay -clock port_clk 0.0 $data_inputs
set_output_delay -clock port_clk 0.0 [all_outputs]
set_false_path -from [get_clocks i_clk]

set out [open $::env(PORTS) w]
puts $out "# unit direction port class need_ns through_ns from_inputs budget_ns"
dict for {name ports} $buses {
  set direction [get_property [lindex $ports 0] direction]
  set through "-"
  set from_inputs "-"
  if {$direction eq "output"} {
    set through [bus_need $ports]
  }
  if {$through ne "-"} {
    set sources {}
    foreach start [get_fanin -to $ports -flat -startpoints_only] {
      set source [bus_name $start]
      if {[string first / $source] < 0 && [get_property $start direction] eq "input"} {
        if {$source ni $sources && $source ne "i_rst_n"} {
          lappend sources $source
        }
      }
    }
    set from_inputs [expr {[llength $sources] ? [join [lsort $sources] ,] : "-"}]
  }
  if {[dict exists $unit_budgets $name]} {
    set budget [dict get $unit_budgets $name]
  } else {
    set budget [expr {$clk_period - $io_max_delay}]
  }
  puts $out "$::env(UNIT) $direction $name [dict get $classes $name] [dict get $needs $name] $through $from_inputs [format %.2f $budget]"
}
close $out
