source $::env(PLATFORM_DIR)/pdn.tcl

set sram_master RM_IHPSG13_1P_256x64_c2_bm_bist
set sram_count 0
foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] getName] eq $sram_master} {
    incr sram_count
  }
}

if {$sram_count > 0} {
  # MACRO SUPPLIES
  add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD!$} -power
  add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDARRAY!$} -power
  add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS!$} -ground
  global_connect

  # MACRO GRID
  # The supply pins are Metal4 columns, VDD! below y = 38.8 um and VDDARRAY! above
  # y = 45.5 um, so the 20 um strap pitch puts power straps over both.
  define_pdn_grid -macro -cells $sram_master -name sram_grid -voltage_domains {CORE} \
    -orient {R0 R180 MX MY} -halo {2 2} -grid_over_boundary
  add_pdn_stripe -grid sram_grid -layer {Metal5} -width {2.0} -spacing {2.0} -pitch {20.0} \
    -offset {4.0} -starts_with POWER
  add_pdn_connect -grid sram_grid -layers {Metal4 Metal5}
  add_pdn_connect -grid sram_grid -layers {Metal5 TopMetal1}
}
