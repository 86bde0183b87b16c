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

# SUPPLY NETS
# Every shape of each supply, the SRAM macros' pins included, must join the grid.
foreach supply {VDD VSS} {
  set joined [check_power_grid -net $supply -dont_require_terminals]
  puts $out "supply_${supply} [expr {$joined ? "joined" : "open"}]"
}
close $out
exit
