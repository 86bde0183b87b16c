#!/usr/bin/env bash
set -uo pipefail
cd "$(dirname "$0")/.."
export TMPDIR=/tmp
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}"
: "${PDK_ROOT:?PDK_ROOT must point to the PDK}"

# UNITS
# The whole block is past the specification's 40,000 cells for one layout, so
# each unit is laid out alone from the same config and SDC. Arguments name a
# subset to lay out. --signoff re-times finished layouts against an SDC file
# without laying them out again, and --report only tabulates.
all_units=(cmd_decoder trigger_mgr regs lane_framer lane_distributor block_splitter power_ctrl
  skid_buffer col_seq tot_packer hitmap_encoder stream_assembler event_builder_reduced eoc_buffer)
other_units=(event_builder)

# REDUCED SIZES
# A variant lays out a unit's own RTL with other top-level parameters. The
# full event builder synthesizes to about 174,000 cells, far past one layout,
# so the list takes it with two column groups instead of eight.
declare -A unit_top=([event_builder_reduced]=event_builder)
declare -A unit_params=([event_builder_reduced]="NUM_GROUPS 2")

# FLOORPLAN SIZING
core_utilization=0.45 # standard cell area over core area
min_core_side=120     # um, the power ring and the stripes need room
pin_spacing=1.6       # um of core edge per port bit, on all four sides
sram_cell_area=93180.5    # um^2, the SRAM macro's Liberty area
sram_keepout_area=172000  # um^2, the macro with its 40 um placement halo
min_sram_core_side=900    # um, the 784 um macro and both halos

# The tag table's four read ports each select from all 64 voted entries, so
# the trigger manager gets a sparser core to give those wires room. The
# stream assembler's merge shifters were still at 2,784 router violations
# after four passes on the common core, so it is spread the same way.
declare -A unit_utilization=([trigger_mgr]=0.30 [stream_assembler]=0.30)

# ARGUMENTS
mode=layout
root=${PWD}/build/pnr
sdc=${PWD}/syn/constraint.sdc
units=()
while [[ $# -gt 0 ]]; do
  case "$1" in
    --report) mode=report ;;
    --signoff) mode=signoff ;;
    --sdc | --root)
      if [[ $# -lt 2 ]]; then
        echo "pnr: FAIL, $1 needs a value"
        exit 1
      fi
      if [[ $1 == --sdc ]]; then
        sdc=$(realpath -m "$2")
      else
        root=$(realpath -m "$2")
      fi
      shift
      ;;
    -*)
      echo "pnr: FAIL, unknown option $1"
      exit 1
      ;;
    *) units+=("$1") ;;
  esac
  shift
done
if [[ ! -f ${sdc} ]]; then
  echo "pnr: FAIL, no SDC file ${sdc}"
  exit 1
fi
for unit in "${units[@]}"; do
  if [[ ! " ${all_units[*]} ${other_units[*]} " =~ " ${unit} " ]]; then
    echo "pnr: FAIL, ${unit} is not a unit of the layout list"
    exit 1
  fi
done
[[ ${#units[@]} -eq 0 ]] && units=("${all_units[@]}")

# Sign-off figures are kept per SDC, named by a hash of its contents.
sdc_key=$(sha1sum "${sdc}" | cut -c 1-8)
parallel_jobs=2
mkdir -p "${root}"

# FLOW COMMAND
set_flow() {
  local unit=$1
  design=sby_${unit_top[${unit}]:-${unit}}
  work=${root}/${unit}
  results=${work}/results/ihp-sg13g2/sby_${unit}/base
  logs=${work}/logs/ihp-sg13g2/sby_${unit}/base
  reports=${work}/reports/ihp-sg13g2/sby_${unit}/base
  flow=(make -C "${FLOW_HOME}" DESIGN_CONFIG="${PWD}/syn/pnr_config.mk" SDC_FILE="${sdc}"
    WORK_HOME="${work}" SBY_UNIT="${unit}" SBY_TOP="${design}"
    SBY_TOP_PARAMS="${unit_params[${unit}]:-}" NUM_CORES="${SBY_PNR_CORES:-2}")
  if [[ -f ${work}/core_side_um.txt ]]; then
    flow+=(SBY_CORE_SIDE="$(cat "${work}/core_side_um.txt")")
  fi
}

# SIGN-OFF
# Static timing of the routed layout with its extracted parasitics and
# propagated clocks, then the open-net check on the same parasitics.
signoff_unit() {
  set_flow "$1"
  local out=${work}/signoff-${sdc_key}.txt
  rm -f "${out}" "${work}/opens.txt"
  if [[ ! -f ${results}/6_final.odb || ! -f ${results}/6_final.spef ]]; then
    echo "pnr: FAIL, $1 has no routed layout in ${work}"
    return 1
  fi
  SBY_SIGNOFF="${out}" SBY_SIGNOFF_SDC="${sdc}" "${flow[@]}" run \
    RUN_SCRIPT="${PWD}/syn/pnr_signoff.tcl" RUN_LOG_NAME_STEM="signoff_${sdc_key}" \
    >"${work}/signoff-${sdc_key}.log" 2>&1

  # The flow's run target pipes through tee, so its exit status says nothing.
  if ! grep -q '^supply_VSS ' "${out}" 2>/dev/null; then
    echo "pnr: FAIL, $1 sign-off stopped, see ${work}/signoff-${sdc_key}.log"
    return 1
  fi
  if ! python3 syn/pnr_opens.py "${results}/6_final.spef" >"${work}/opens.txt"; then
    echo "pnr: FAIL, $1 open-net check stopped"
    return 1
  fi
}

# LAYOUT
run_unit() {
  local unit=$1
  rm -rf "${root:?}/${unit}"
  set_flow "${unit}"
  mkdir -p "${work}"
  echo "running" >"${work}/status.txt"
  local start=${SECONDS}
  local commit
  commit=$(git log -1 --format=%h -- rtl 2>/dev/null || echo unknown)
  if [[ -n $(git status --porcelain -- rtl 2>/dev/null) ]]; then
    commit+="+changes"
  fi
  echo "${commit}" >"${work}/rtl_commit.txt"

  # SYNTHESIS
  if ! "${flow[@]}" synth >"${work}/flow_synth.log" 2>&1; then
    echo "synthesis failed, see ${work}/flow_synth.log" >"${work}/status.txt"
    echo "$((SECONDS - start))" >"${work}/runtime_s.txt"
    return 1
  fi

  # CORE SIZE
  # Large enough for the cells at the target utilization, the ports and the ring.
  local area bits srams side utilization
  utilization=${unit_utilization[${unit}]:-${core_utilization}}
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
  side=$(awk -v a="${area}" -v u="${utilization}" -v b="${bits}" -v p="${pin_spacing}" \
    -v n="${srams}" -v ma="${sram_cell_area}" -v mk="${sram_keepout_area}" \
    -v m="${min_core_side}" -v mm="${min_sram_core_side}" 'BEGIN {
      s = sqrt((a - n * ma) / u + n * mk)
      if (b * p / 4 > s) s = b * p / 4
      if (m > s) s = m
      if (n > 0 && mm > s) s = mm
      print int(s / 10 + 1) * 10 }')
  echo "${side}" >"${work}/core_side_um.txt"
  flow+=(SBY_CORE_SIDE="${side}")

  # PLACE AND ROUTE
  if ! "${flow[@]}" "${logs}/6_report.log" "${results}/6_final.sdc" \
    >"${work}/flow.log" 2>&1; then
    echo "the flow stopped, see ${work}/flow.log" >"${work}/status.txt"
    echo "$((SECONDS - start))" >"${work}/runtime_s.txt"
    return 1
  fi
  echo "$((SECONDS - start))" >"${work}/runtime_s.txt"

  if ! signoff_unit "${unit}"; then
    echo "the sign-off stopped, see ${work}/signoff-${sdc_key}.log" >"${work}/status.txt"
    return 1
  fi
  echo "done" >"${work}/status.txt"
}

# RUNS
case "${mode}" in
  layout)
    for unit in "${units[@]}"; do
      while [[ $(jobs -rp | wc -l) -ge ${parallel_jobs} ]]; do
        wait -n
      done
      echo "pnr: ${unit} started, logs in ${root}/${unit}"
      run_unit "${unit}" &
    done
    wait
    ;;
  signoff)
    for unit in "${units[@]}"; do
      echo "pnr: ${unit} signed off against ${sdc}"
      signoff_unit "${unit}"
    done
    ;;
esac

# REPORT
python3 syn/pnr_report.py --root "${root}" --sdc "${sdc}" "${units[@]}" |
  tee "${root}/summary-${sdc_key}.txt"
exit "${PIPESTATUS[0]}"
