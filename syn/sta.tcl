foreach lib $::env(SBY_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SBY_NETLIST)
link_design sby_top
read_sdc $::env(SBY_SDC)

# The reset is one unbuffered net until placement, so its paths are timed in
# the layout run and left out here.
set_false_path -from [get_ports i_rst_n]

# REPORTS
set timing $::env(SBY_TIMING)
report_worst_slack -max -digits 3 > $timing
report_tns -max -digits 3 >> $timing
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -format summary -digits 3 >> $timing
report_checks -path_delay max -group_path_count 3 -endpoint_path_count 1 \
  -fields {fanout capacitance slew} -digits 3 >> $timing
