read_liberty $::env(LIB)
read_liberty $::env(SRAMLIB)
read_verilog $::env(NET)
link_design $::env(UNIT)
set ::env(DESIGN_NAME) $::env(UNIT)
source [file join [file dirname [info script]] constraint.sdc]

# The reset is one unbuffered net before placement, so it is left to the layout.
set_false_path -from [get_ports i_rst_n]

report_worst_slack -max -digits 3
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 -digits 3
