source $::env(SCRIPTS_DIR)/util.tcl

# DESIGN, SDC AND PARASITICS
# The design is loaded by hand rather than with the flow's load_design, which
# reads only the SDC that the layout wrote. Re-timing against a later SDC needs
# the constraints of that file alone.
source_env_var_if_exists PLATFORM_TCL
source $::env(SCRIPTS_DIR)/read_liberty.tcl
read_db $::env(RESULTS_DIR)/6_final.odb
read_sdc $::env(SBY_SIGNOFF_SDC)
if {[file exists $::env(PLATFORM_DIR)/derate.tcl]} {
  source $::env(PLATFORM_DIR)/derate.tcl
}
source $::env(PLATFORM_DIR)/setRC.tcl
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]
set out [open $::env(SBY_SIGNOFF) w]
puts $out "sdc $::env(SBY_SIGNOFF_SDC)"

# CELLS AND AREA
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set used_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set logic 0
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] in {SIGNAL CLOCK}} {
      set logic 1
      break
    }
  }
  if {!$logic} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
  set used_area [expr {$used_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts $out "cells $cells"
puts $out "macros $macros"
puts $out [format "core_area_um2 %.0f" $core_area]
puts $out [format "utilization_pct %.1f" [expr {100.0 * $used_area / $core_area}]]

# ROUTING
# A net counts as unrouted when it joins two or more pins and holds no wire.
# Opens inside a routed net are found in the extracted parasitics instead.
set routable 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getBTermCount] + [llength [$net getITerms]] < 2} {
    continue
  }
  incr routable
  if {[$net getWire] eq "NULL" && ![$net isConnectedByAbutment]} {
    incr unrouted
  }
}
puts $out "routable_nets $routable"
puts $out "unrouted_nets $unrouted"
puts $out "routed [expr {[design_is_routed -verbose] ? "yes" : "no"}]"

# TIMING AT BOTH CORNERS
foreach corner {slow fast} {
  puts $out [format "setup_%s_ns %.3f" $corner [sta::worst_slack -max -corner $corner]]
  puts $out [format "hold_%s_ns %.3f" $corner [sta::worst_slack -min -corner $corner]]
}

# CLOCK INSERTION DELAY
# Arrival of the rising clock edge at a pin, in ns from the unit's clock port.
# The pin properties give only the worst over both corners, so the arrival is
# read from the propagated clock paths, whose tag names the corner.
proc clock_arrival {pin corner} {
  set arrival ""
  foreach vertex [sta::Pin_vertices $pin] {
    if {$vertex eq "NULL"} {
      continue
    }
    set paths [sta::Vertex_path_iterator $vertex rise max]
    while {[sta::VertexPathIterator_has_next $paths]} {
      set path [sta::VertexPathIterator_next $paths]
      set tag [sta::Path_tag $path]
      if {[lindex $tag 1] ne $corner || [string first "(clock prop)" $tag] < 0} {
        continue
      }
      set time [expr {[sta::Path_arrival $path] * 1e9}]
      if {$arrival eq "" || $time > $arrival} {
        set arrival $time
      }
    }
    sta::VertexPathIterator_finish $paths
  }
  return $arrival
}

proc is_clocked {pin} {
  foreach corner {slow fast} {
    if {[clock_arrival $pin $corner] ne ""} {
      return 1
    }
  }
  return 0
}

# Flops, latches and SRAM macros end the clock tree. Clock gates sit inside
# it and are kept apart.
proc sink_kind {inst} {
  set ref [get_property $inst ref_name]
  if {[regexp {^sg13g2_(s?df|dl[hl])} $ref] || [regexp {^RM_IHPSG13} $ref]} {
    return register
  }
  if {[regexp {^sg13g2_s?lgcp} $ref]} {
    return gate
  }
  return none
}

proc clock_pin {inst} {
  foreach pin [get_pins -of_objects $inst -filter "direction==input"] {
    if {[is_clocked $pin]} {
      return $pin
    }
  }
  error "pnr_signoff: no clocked pin on [get_full_name $inst]"
}

# A sink with no arrival at a corner stops the sign-off, so a missing figure
# never reads as zero.
proc write_range {out key pins} {
  foreach corner {slow fast} {
    if {[llength $pins] == 0} {
      puts $out "$key $corner - - 0"
      continue
    }
    set arrivals {}
    foreach pin $pins {
      set arrival [clock_arrival $pin $corner]
      if {$arrival eq ""} {
        error "pnr_signoff: no $corner clock arrival at [get_full_name $pin]"
      }
      lappend arrivals $arrival
    }
    set arrivals [lsort -real $arrivals]
    puts $out [format "%s %s %.3f %.3f %d" $key $corner [lindex $arrivals 0] [lindex $arrivals end] \
      [llength $pins]]
  }
}

set sink_pins [dict create register {} gate {}]
set sink_of [dict create]
foreach inst [get_cells *] {
  set kind [sink_kind $inst]
  if {$kind eq "none"} {
    continue
  }
  set pin [clock_pin $inst]
  dict lappend sink_pins $kind $pin
  dict set sink_of [get_full_name $inst] $pin
}
foreach kind {register gate} {
  write_range $out "latency_${kind}" [dict get $sink_pins $kind]
}

# PORTS
# The sinks behind a port are the flops that launch an output or capture an
# input. A port that passes straight to an output has none and is written with
# a count of zero. Port slacks are the worst over the bits and both corners.
proc port_bits {name} {
  set ports {}
  foreach port [get_ports -quiet ${name}*] {
    regexp {^(.*?)(\[[0-9]+\])?$} [get_full_name $port] -> base
    if {$base eq $name} {
      lappend ports $port
    }
  }
  return $ports
}

proc sinks_at {pins} {
  upvar sink_of sink_of
  set sinks {}
  foreach pin $pins {
    if {[sta::Pin_is_top_level_port $pin]} {
      continue
    }
    set inst [get_full_name [sta::Pin_instance $pin]]
    if {[dict exists $sink_of $inst]} {
      lappend sinks [dict get $sink_of $inst]
    }
  }
  return [lsort -unique $sinks]
}

proc port_slack {ports property} {
  set worst ""
  foreach port $ports {
    set slack [get_property $port $property]
    if {![string is double -strict $slack] || abs($slack) > 1e6} {
      continue
    }
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
  }
  if {$worst eq ""} {
    return "-"
  }
  return [format %.3f $worst]
}

set buses {}
foreach port [concat [all_inputs -no_clocks] [all_outputs]] {
  regexp {^(.*?)(\[[0-9]+\])?$} [get_full_name $port] -> base
  if {$base ni $buses} {
    lappend buses $base
  }
}
foreach bus [lsort $buses] {
  set ports [port_bits $bus]
  if {[get_property [lindex $ports 0] direction] eq "input"} {
    set sinks [sinks_at [get_fanout -from $ports -flat -endpoints_only]]
  } else {
    # Gated clocks leave the power controller as outputs.
    set clocked {}
    foreach port $ports {
      set pin [sta::get_port_pin $port]
      if {[is_clocked $pin]} {
        lappend clocked $pin
      }
    }
    if {[llength $clocked]} {
      write_range $out "clock_output $bus" $clocked
      continue
    }
    set sinks [sinks_at [get_fanin -to $ports -flat -startpoints_only]]
  }
  write_range $out "port_latency $bus" $sinks
  puts $out "port_slack $bus [port_slack $ports slack_max] [port_slack $ports slack_min]"
}

# SUPPLY NETS
# Every shape of each supply, the SRAM macros' pins included, must join the grid.
foreach supply {VDD VSS} {
  set joined [check_power_grid -net $supply -dont_require_terminals]
  puts $out "supply_${supply} [expr {$joined ? "joined" : "open"}]"
}
close $out
exit
