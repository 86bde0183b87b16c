# HOLD REPAIR AFTER THE ANTENNA REPAIR
# The flow repairs hold on global-route parasitics before it repairs the
# antennas, and the diodes and jumpers reroute the nets they sit on. The hold
# repair therefore runs once more here, after the antenna repair, and the nets
# it touches are routed again before the guides are written.
log_cmd estimate_parasitics -global_routing
log_cmd global_route -start_incremental
repair_timing_helper -hold
log_cmd detailed_placement
log_cmd global_route -end_incremental \
  -congestion_report_file $::env(REPORTS_DIR)/congestion_post_hold_after_antenna.rpt
log_cmd estimate_parasitics -global_routing
