# CORNER FIGURES
# The flow's own worst-slack metrics take the worst over both corners, so
# each corner is added here with the clock latency of its report.
foreach corner $::env(CORNERS) {
  utl::metric_float "timing__setup__ws__corner:$corner" [sta::worst_slack -max -corner $corner]
  utl::metric_float "timing__hold__ws__corner:$corner" [sta::worst_slack -min -corner $corner]
  report_clock_latency -scenes $corner -digits 3 > $::env(REPORTS_DIR)/6_clock_latency_$corner.rpt
}

# SUPPLY NETS
# Every shape of each supply, the SRAM macros' pins included, must join the grid.
foreach supply {VDD VSS} {
  utl::metric_int "power__grid__${supply}__joined" [check_power_grid -net $supply -dont_require_terminals]
}
