# Sorts every port of one synthesized unit into registered and combinational,
# and measures the time the unit's own logic takes on it.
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

# Walks from a port through buffers to the cells beyond, backward for an
# output and forward for an input.
proc port_class {port direction} {
  set class [expr {$direction eq "output" ? "constant" : "unused"}]
  set pins [list $port]
  set seen {}
  while {[llength $pins]} {
    set pin [lindex $pins 0]
    set pins [lrange $pins 1 end]
    if {$direction eq "output"} {
      set cells [get_fanin -to $pin -flat -only_cells -levels 1]
      set next output
    } else {
      set cells [get_fanout -from $pin -flat -only_cells -levels 1]
      set next input
    }
    foreach inst $cells {
      set name [get_full_name $inst]
      if {$name in $seen} {
        continue
      }
      lappend seen $name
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

proc worst_need {args} {
  upvar period period
  set ends [find_timing_paths {*}$args -path_delay max -group_path_count 1]
  if {[llength $ends] == 0} {
    return "-"
  }
  set slack [[lindex $ends 0] slack]
  return [format %.2f [expr {$period - $slack * 1e9}]]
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
set out [open $::env(PORTS) w]
puts $out "# unit direction port class need_ns through_ns from_inputs budget_ns"
dict for {name ports} $buses {
  set direction [get_property [lindex $ports 0] direction]
  set class unused
  foreach port $ports {
    set bit_class [port_class $port $direction]
    if {$bit_class eq "logic"} {
      set class logic
      break
    }
    if {$bit_class eq "register" || $class eq "unused"} {
      set class $bit_class
    }
  }
  if {$direction eq "output"} {
    set need [worst_need -to $ports]
    set through [worst_need -from $data_inputs -to $ports]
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
  } else {
    set need [worst_need -from $ports]
    set through "-"
    set from_inputs "-"
  }
  if {[dict exists $unit_budgets $name]} {
    set budget [dict get $unit_budgets $name]
  } else {
    set budget [expr {$clk_period - $io_max_delay}]
  }
  puts $out "$::env(UNIT) $direction $name $class $need $through $from_inputs [format %.2f $budget]"
}
close $out
