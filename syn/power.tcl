foreach lib $::env(SBY_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SBY_NETLIST)
link_design sby_top
read_sdc $::env(SBY_SDC)

# ACTIVITY FROM THE NETLIST SIMULATION
read_vcd -scope tb_top/u_dut $::env(SBY_VCD)

# REPORTS
set report $::env(SBY_POWER)
report_activity_annotation > $report
report_power -digits 4 >> $report
