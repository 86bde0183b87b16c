# REPAIR AFTER THE ANTENNA REPAIR
# The flow repairs the design and the timing on global-route parasitics before
# it repairs the antennas, and the jumpers and diodes reroute the nets they sit
# on. In the EoC buffer's layout a rerouted payload output was left behind a
# one-drive gate with a 2.5 ns slew, and hold repaired before that reroute
# had been lost on SRAM data pins. The flow's own design and timing repairs
# therefore run once more here, after the antenna repair, and the nets they
# touch are routed again before the guides are written.
# The antennas are repaired again with a 30 % margin on the ratios first,
# because the detailed router found 39 more on the real wires and its diodes
# and reroute again came after the last hold repair.
log_cmd repair_antennas -ratio_margin 30 -iterations 5
log_cmd estimate_parasitics -global_routing
log_cmd global_route -start_incremental
repair_design_helper
repair_timing_helper
log_cmd detailed_placement
log_cmd global_route -end_incremental \
  -congestion_report_file $::env(REPORTS_DIR)/congestion_post_antenna_repair.rpt
log_cmd estimate_parasitics -global_routing
