foreach lef $::env(SBY_LEFS) {
  read_lef $lef
}
foreach lib $::env(SBY_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SBY_NETLIST)
link_design $::env(SBY_TOP)
read_sdc $::env(SBY_SDC)
source $::env(PLATFORM_DIR)/setRC.tcl
set_dont_use $::env(SBY_DONT_USE)

# The repair needs rows, so the core is sized from the cell area as in the
# floorplan step. Nothing is placed, so every wire has zero length.
initialize_floorplan -utilization 40 -aspect_ratio 1 -core_space 20 -site CoreSite

# PATH LIST
proc unit_of {cell} {
  set name [get_full_name $cell]
  set slash [string first / $name]
  if {$slash < 0} {
    return top
  }
  return [string range $name 0 [expr {$slash - 1}]]
}

# One line per path: slack, start, end, units on the way, cells on the way
# and how many of those the repair added.
proc write_paths {file count} {
  set out [open $file a]
  foreach path_end [find_timing_paths -path_delay max -group_path_count $count \
                      -endpoint_path_count 1 -slack_max -1e-6] {
    set units {}
    set cells {}
    set added 0
    foreach point [get_property $path_end points] {
      set pin [get_property $point pin]
      if {[get_property $pin direction] ne "output" || [catch {get_cells -of_objects $pin} cell]} {
        continue
      }
      if {$cell eq "" || [lsearch -exact $cells [get_full_name $cell]] >= 0} {
        continue
      }
      lappend cells [get_full_name $cell]
      set unit [unit_of $cell]
      set base [lindex [split [get_full_name $cell] /] end]
      if {[regexp {^(gain|split|rebuffer|wire|max_cap|max_length|buffer)[0-9]+$} $base]} {
        incr added
        continue
      }
      if {[lindex $units end] ne $unit} {
        lappend units $unit
      }
    }
    puts $out [format "path %.3f %s %s levels %d added %d units %s" \
                 [get_property $path_end slack] \
                 [get_full_name [get_property $path_end startpoint]] \
                 [get_full_name [get_property $path_end endpoint]] \
                 [expr {[llength $cells] - 1}] $added [join $units ,]]
  }
  close $out
}

# BUFFERING AND REPAIR
# The synchronous reset is a data net like any other once it is buffered,
# so it is timed here.
repair_design -pre_placement
repair_timing -setup -repair_tns $::env(SBY_REPAIR_TNS)

# REPORTS
set report $::env(SBY_TIMING)
set worst [sta::format_time [sta::worst_slack_cmd max] 3]
set tns [sta::format_time [sta::total_negative_slack_cmd max] 3]
set failing [llength [find_timing_paths -path_delay max -group_path_count 1000000 \
                        -endpoint_path_count 1 -slack_max -1e-6]]

# A later search frees the paths of an earlier one, so each is read at once.
set reset_paths [find_timing_paths -path_delay max -from [get_ports i_rst_n]]
if {[llength $reset_paths] == 0} {
  error "no timed path starts at i_rst_n"
}
set reset_slack [get_property [lindex $reset_paths 0] slack]
set worst_path [lindex [find_timing_paths -path_delay max -sort_by_slack] 0]
set worst_ends "[get_full_name [get_property $worst_path startpoint]]\
  [get_full_name [get_property $worst_path endpoint]]"

set out [open $report w]
puts $out "after buffering worst slack $worst"
puts $out "after buffering tns $tns"
puts $out "after buffering failing endpoints $failing"
puts $out "after buffering reset worst slack [format %.3f $reset_slack]"
puts $out "after buffering worst path $worst_ends"
puts $out "instances [llength [get_cells -hierarchical *]]"
close $out
write_paths $report $::env(SBY_PATHS)
report_checks -path_delay max -group_path_count 3 -endpoint_path_count 1 \
  -fields {fanout capacitance slew} -digits 3 >> $report
