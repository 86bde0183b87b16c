#!/usr/bin/env bash
# Usage: pnr.sh [--signoff | --report] [--sdc file] [--root dir] [unit ...]
set -uo pipefail
cd "$(dirname "$0")/.."
export TMPDIR=/tmp
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}"
: "${PDK_ROOT:?PDK_ROOT must point to the PDK}"

# UNITS
# The whole block is past the specification's 40,000 cells for one layout, so
# each unit is laid out alone, at full size, from the same config and SDC.
all_units=(cmd_decoder trigger_mgr regs status_capture lane_framer lane_distributor block_splitter
  power_ctrl skid_buffer col_seq tot_packer hitmap_encoder stream_assembler tot_hist self_trigger timestamp
  event_builder eoc_buffer agg_input)

# FLOORPLAN SIZING
# The trigger manager's tag table read ports, the stream assembler's merge
# shifters and the event builder's view selects did not route on the common
# core, so they get a sparser one. So do the EoC buffer, whose registered view
# adds the ordering fields of eight ring positions beside its four 12:1 view
# muxes and the macro pins, and the lane framer, whose pattern generator holds
# four 64-step XOR networks in about 2,000 cells. Both were still in detailed
# routing with thousands of violations on the common core.
core_utilization=0.45     # standard cell area over core area
declare -A unit_utilization=([trigger_mgr]=0.30 [stream_assembler]=0.30 [event_builder]=0.30
  [eoc_buffer]=0.30 [lane_framer]=0.30)
min_core_side=120         # um, the power ring and the stripes need room
pin_spacing=1.6           # um of core edge per port bit, on all four sides
sram_cell_area=93180.5    # um^2, the SRAM macro's Liberty area
sram_keepout_area=172000  # um^2, the macro with its 40 um placement halo
min_sram_core_side=900    # um, the 784 um macro and both halos

# ARGUMENTS
mode=layout
root=${PWD}/build/pnr
sdc=${PWD}/syn/constraint.sdc
units=()
while [[ $# -gt 0 ]]; do
  case "$1" in
    --report | --signoff) mode=${1#--} ;;
    --sdc | --root)
      [[ $# -ge 2 ]] || { echo "pnr: FAIL, $1 needs a value" && exit 1; }
      [[ $1 == --sdc ]] && sdc=$(realpath -m "$2") || root=$(realpath -m "$2")
      shift
      ;;
    -*) echo "pnr: FAIL, unknown option $1" && exit 1 ;;
    *) units+=("$1") ;;
  esac
  shift
done
[[ -f ${sdc} ]] || { echo "pnr: FAIL, no SDC file ${sdc}" && exit 1; }
[[ ${#units[@]} -eq 0 ]] && units=("${all_units[@]}")
for unit in "${units[@]}"; do
  [[ " ${all_units[*]} " == *" ${unit} "* ]] || { echo "pnr: FAIL, no unit ${unit}" && exit 1; }
done
sdc_key=$(sha1sum "${sdc}" | cut -c 1-8)
mkdir -p "${root}"

# FLOW COMMAND
set_flow() {
  design=sby_$1
  work=${root}/$1
  results=${work}/results/ihp-sg13g2/sby_$1/base
  logs=${work}/logs/ihp-sg13g2/sby_$1/base
  flow=(nice -n 10 make -C "${FLOW_HOME}" DESIGN_CONFIG="${PWD}/syn/pnr_config.mk" SDC_FILE="${sdc}"
    WORK_HOME="${work}" SBY_UNIT="$1" SBY_TOP="${design}" NUM_CORES="${SBY_PNR_CORES:-2}")
  [[ -f ${work}/core_side_um.txt ]] && flow+=(SBY_CORE_SIDE="$(cat "${work}/core_side_um.txt")")
}

# LAYOUT
# The core is large enough for the cells at the target utilization, the port
# bits along its edge and the SRAM macros with their halos.
run_unit() {
  rm -rf "${root:?}/$1"
  set_flow "$1"
  mkdir -p "${work}"
  echo running >"${work}/status.txt"
  git log -1 --format=%h -- rtl >"${work}/rtl_commit.txt"
  [[ -z $(git status --porcelain -- rtl) ]] || sed -i 's/$/+changes/' "${work}/rtl_commit.txt"
  local start=${SECONDS}
  if ! "${flow[@]}" synth >"${work}/flow_synth.log" 2>&1; then
    echo "synthesis failed, see ${work}/flow_synth.log" >"${work}/status.txt"
    return 1
  fi
  local netlist=${results}/1_2_yosys.v area bits srams side
  area=$(awk '/Chip area for (top )?module/ {print $NF}' "${work}/reports/ihp-sg13g2/sby_$1/base/synth_stat.txt" | tail -n 1)
  srams=$(grep -cE '^ *RM_IHPSG13_[^ ]+ [^ ]+ \($' "${netlist}")
  bits=$(sed -n "/^module ${design}(/,/^endmodule/p" "${netlist}" |
    sed -nE 's/^ *(input|output) +(\[([0-9]+):([0-9]+)\])?.*/\3 \4/p' |
    awk '{ n += ($1 == "") ? 1 : $1 - $2 + 1 } END { print n + 0 }')
  side=$(awk -v a="${area}" -v u="${unit_utilization[$1]:-${core_utilization}}" -v b="${bits}" \
    -v p="${pin_spacing}" -v n="${srams}" -v ma="${sram_cell_area}" -v mk="${sram_keepout_area}" \
    -v m="${min_core_side}" -v mm="${min_sram_core_side}" 'BEGIN {
      if (a == "") exit 1
      s = sqrt((a - n * ma) / u + n * mk)
      if (b * p / 4 > s) s = b * p / 4
      if (m > s) s = m
      if (n > 0 && mm > s) s = mm
      print int(s / 10 + 1) * 10 }') || {
    echo "no synthesized area" >"${work}/status.txt" && return 1
  }
  echo "${side}" >"${work}/core_side_um.txt"
  flow+=(SBY_CORE_SIDE="${side}")
  "${flow[@]}" "${logs}/6_report.log" "${results}/6_final.sdc" >"${work}/flow.log" 2>&1
  local rc=$?
  echo "$((SECONDS - start))" >"${work}/runtime_s.txt"
  echo "${sdc_key}" >"${work}/sdc_key.txt"
  [[ ${rc} -eq 0 ]] && echo done >"${work}/status.txt" || echo "the flow stopped, see ${work}/flow.log" >"${work}/status.txt"
}

# SIGN-OFF AGAINST ANOTHER SDC
# The flow's final report runs again on the routed layout with the given SDC
# in place of the one the layout wrote.
signoff_unit() {
  set_flow "$1"
  if [[ $(cat "${work}/status.txt" 2>/dev/null) != done ]]; then
    echo "pnr: FAIL, $1 has no finished layout in ${work}" && return 1
  fi
  cp "${sdc}" "${results}/6_1_fill.sdc"
  echo "signing off" >"${work}/sdc_key.txt"
  "${flow[@]}" do-6_report >"${work}/signoff.log" 2>&1 && echo "${sdc_key}" >"${work}/sdc_key.txt"
}

# RUNS
for unit in "${units[@]}"; do
  case "${mode}" in
    layout)
      while [[ $(jobs -rp | wc -l) -ge 2 ]]; do wait -n; done
      echo "pnr: ${unit} started, logs in ${root}/${unit}"
      run_unit "${unit}" &
      ;;
    signoff) echo "pnr: ${unit} signed off against ${sdc}" && signoff_unit "${unit}" ;;
  esac
done
wait

# REPORT
python3 syn/pnr_report.py "${root}" "${sdc_key}" "${units[@]}" | tee "${root}/summary-${sdc_key}.txt"
exit "${PIPESTATUS[0]}"
