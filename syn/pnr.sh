#!/usr/bin/env bash
set -uo pipefail
cd "$(dirname "$0")/.."
export TMPDIR=/tmp
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}"
: "${PDK_ROOT:?PDK_ROOT must point to the PDK}"

# UNITS
# The whole block is past the specification's 40,000 cells for one layout, so
# each unit is laid out alone from the same config and SDC. Arguments name a
# subset to lay out, and --report only tabulates the layouts in build/pnr.
all_units=(cmd_decoder trigger_mgr regs lane_framer lane_distributor block_splitter power_ctrl
  skid_buffer col_seq tot_packer hitmap_encoder stream_assembler event_builder eoc_buffer)

# FLOORPLAN SIZING
core_utilization=0.45 # standard cell area over core area
min_core_side=120     # um, the power ring and the stripes need room
pin_spacing=1.6       # um of core edge per port bit, on all four sides
sram_cell_area=93180.5    # um^2, the SRAM macro's Liberty area
sram_keepout_area=172000  # um^2, the macro with its 40 um placement halo
min_sram_core_side=900    # um, the 784 um macro and both halos

parallel_jobs=2
root=${PWD}/build/pnr
mkdir -p "${root}"

# SIGN-OFF SCRIPT
# Run inside the flow, so the corners, libraries and RC settings are the flow's own.
cat >"${root}/signoff.tcl" <<'EOF'
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]
set out [open $::env(SBY_SIGNOFF) w]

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
puts $out "routed [expr {[design_is_routed -verbose] ? "yes" : "no"}]"

# TIMING AT BOTH CORNERS
foreach corner {slow fast} {
  puts $out [format "setup_%s_ns %.3f" $corner [sta::worst_slack -max -corner $corner]]
  puts $out [format "hold_%s_ns %.3f" $corner [sta::worst_slack -min -corner $corner]]
}
close $out
EOF

run_unit() {
  local unit=$1
  local design=sby_${unit}
  local work=${root}/${unit}
  local results=${work}/results/ihp-sg13g2/${design}/base
  local logs=${work}/logs/ihp-sg13g2/${design}/base
  local reports=${work}/reports/ihp-sg13g2/${design}/base
  local flow=(make -C "${FLOW_HOME}" DESIGN_CONFIG="${PWD}/syn/pnr_config.mk"
    WORK_HOME="${work}" SBY_UNIT="${unit}" NUM_CORES=${SBY_PNR_CORES:-2})
  rm -rf "${work}"
  mkdir -p "${work}"
  echo "running" >"${work}/status.txt"
  local start=${SECONDS}

  # SYNTHESIS
  if ! "${flow[@]}" synth >"${work}/flow_synth.log" 2>&1; then
    echo "synthesis failed, see ${work}/flow_synth.log" >"${work}/status.txt"
    echo "$((SECONDS - start))" >"${work}/runtime_s.txt"
    return 1
  fi

  # CORE SIZE
  # Large enough for the cells at the target utilization, the ports and the ring.
  local area bits srams side
  area=$(awk '/Chip area for (top )?module/ {print $NF}' "${reports}/synth_stat.txt" | tail -n 1)
  srams=$(grep -cE '^ *RM_IHPSG13_[^ ]+ [^ ]+ \($' "${results}/1_2_yosys.v")
  # The triplicated registers keep their own modules, so only the unit's ports count.
  bits=$(sed -n "/^module ${design}(/,/^endmodule/p" "${results}/1_2_yosys.v" |
    sed -nE 's/^ *(input|output) +(\[([0-9]+):([0-9]+)\])?.*/\3 \4/p' |
    awk '{ n += ($1 == "") ? 1 : $1 - $2 + 1 } END { print n + 0 }')
  if [[ -z "${area}" ]]; then
    echo "no synthesized area in ${reports}/synth_stat.txt" >"${work}/status.txt"
    return 1
  fi
  side=$(awk -v a="${area}" -v u="${core_utilization}" -v b="${bits}" -v p="${pin_spacing}" \
    -v n="${srams}" -v ma="${sram_cell_area}" -v mk="${sram_keepout_area}" \
    -v m="${min_core_side}" -v mm="${min_sram_core_side}" 'BEGIN {
      s = sqrt((a - n * ma) / u + n * mk)
      if (b * p / 4 > s) s = b * p / 4
      if (m > s) s = m
      if (n > 0 && mm > s) s = mm
      print int(s / 10 + 1) * 10 }')
  echo "${side}" >"${work}/core_side_um.txt"

  # LAYOUT
  if ! "${flow[@]}" SBY_CORE_SIDE="${side}" "${logs}/6_report.log" "${results}/6_final.sdc" \
    >"${work}/flow.log" 2>&1; then
    echo "the flow stopped, see ${work}/flow.log" >"${work}/status.txt"
    echo "$((SECONDS - start))" >"${work}/runtime_s.txt"
    return 1
  fi
  echo "$((SECONDS - start))" >"${work}/runtime_s.txt"

  # SIGN-OFF FIGURES
  if ! SBY_SIGNOFF="${work}/signoff.txt" "${flow[@]}" SBY_CORE_SIDE="${side}" run \
    RUN_SCRIPT="${root}/signoff.tcl" >"${work}/signoff.log" 2>&1; then
    echo "the sign-off script stopped, see ${work}/signoff.log" >"${work}/status.txt"
    return 1
  fi
  echo "done" >"${work}/status.txt"
}

# LAYOUTS
report_only=0
units=()
for arg in "$@"; do
  case "${arg}" in
    --report) report_only=1 ;;
    *) units+=("${arg}") ;;
  esac
done
[[ ${#units[@]} -eq 0 ]] && units=("${all_units[@]}")

if [[ ${report_only} -eq 0 ]]; then
  for unit in "${units[@]}"; do
    if [[ ! " ${all_units[*]} " =~ " ${unit} " ]]; then
      echo "pnr: FAIL, ${unit} is not a unit of the layout list"
      exit 1
    fi
  done
  for unit in "${units[@]}"; do
    while [[ $(jobs -rp | wc -l) -ge ${parallel_jobs} ]]; do
      wait -n
    done
    echo "pnr: ${unit} started, logs in ${root}/${unit}"
    run_unit "${unit}" &
  done
  wait
fi

# REPORT
python3 syn/pnr_report.py --root "${root}" "${all_units[@]}" | tee "${root}/summary.txt"
exit "${PIPESTATUS[0]}"
