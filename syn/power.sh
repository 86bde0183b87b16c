#!/usr/bin/env bash
# OpenSTA power of the synthesized netlist at the typical corner, from netlist-simulation VCDs.
set -euo pipefail
cd "$(dirname "$0")/.."

export TMPDIR=/tmp
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}"
: "${PDK_ROOT:?PDK_ROOT must point to the PDK}"

out=build/power
netlist=build/syn/results/ihp-sg13g2/sby_top/base/1_2_yosys.v
stdcell_lib=${FLOW_HOME}/platforms/ihp-sg13g2/lib/sg13g2_stdcell_typ_1p20V_25C.lib
sram_lib=${PDK_ROOT}/ihp-sg13g2/libs.ref/sg13g2_sram/lib/RM_IHPSG13_1P_256x64_c2_bm_bist_typ_1p20V_25C.lib
window=4000
annotated_floor=90
clock_ps=$(awk '/^set clk_period/ {printf "%d", $3 * 1000}' syn/constraint.sdc)
cases=("power_low_occ 1e-6" "power_high_occ 1e-3")

fail() {
  echo "power: FAIL, $*"
  exit 1
}

command -v sta >/dev/null || fail "sta is not on PATH"
[[ -n "${clock_ps}" ]] || fail "no clk_period in syn/constraint.sdc"
for file in "${netlist}" "${stdcell_lib}" "${sram_lib}"; do
  [[ -f "${file}" ]] || fail "${file} is missing (the netlist comes from make synth)"
done
./syn/netlist_sim.sh --build-only || fail "no netlist testbench"
mkdir -p "${out}"

# ONE OCCUPANCY
# The two cases run side by side, each in its own subshell, so a failure
# ends only its own case. Each writes a summary file, printed in order.
power_case() {
  local name=$1 occupancy=$2
  local log=${out}/${name}.log vcd=${out}/${name}.vcd start_ps end_ps sim_ps scale share

  # SIMULATION WITH A VCD OF THE WINDOW
  # The netlist probe ends the run with the window, so the test's result line
  # is never printed. A check that fails before then stops the run with an
  # error. The dump is cut at the last time stamp of the window.
  nice -n 10 build/gls/top/Vtb_top +TEST="${name}" +SEED=1 +verilator+rand+reset+2 +verilator+seed+1 \
    +VCD="${vcd}.full" +VCD_CYCLES="${window}" >"${log}" 2>&1 ||
    fail "test ${name} stopped on the netlist before the end of its window, see ${log}"
  ! grep -q "^TEST ${name} FAIL" "${log}" || fail "test ${name} on the netlist, see ${log}"
  start_ps=$(awk '/^GLS VCD window/ {print $(NF-2)}' "${log}")
  end_ps=$(awk '/^GLS VCD window/ {print $NF}' "${log}")
  [[ -n "${end_ps}" ]] || fail "no VCD window line in ${log}"
  grep -q '^\$timescale 1ps \$end' "${vcd}.full" || fail "${vcd}.full is not in picoseconds"

  # TIME SCALE
  # The testbench clock runs at 50 ns, so the time stamps are divided down
  # to the SDC period. OpenSTA would otherwise take the transitions of one
  # simulated cycle as spread over four clock periods.
  sim_ps=$(((end_ps - start_ps) / window))
  scale=$((sim_ps / clock_ps))
  ((scale >= 1 && scale * clock_ps == sim_ps)) ||
    fail "simulated clock of ${sim_ps} ps is not a whole multiple of ${clock_ps} ps"
  # Real variables are dropped. They are testbench probes, never netlist
  # pins, and OpenSTA's VCD reader takes a real value's identifier that
  # starts with # for a time stamp.
  awk -v end="${end_ps}" -v scale="${scale}" '
    /^[ \t]*\$var real / { next }
    /^r/ { next }
    /^#/ {
      t = substr($0, 2) + 0
      if (t > end) exit
      if (t % scale != 0) { print "time " t " is not a multiple of " scale > "/dev/stderr"; exit 1 }
      printf "#%d\n", t / scale
      next
    }
    { print }' "${vcd}.full" >"${vcd}" || fail "could not rescale ${vcd}.full"
  rm -f "${vcd}.full"

  # POWER
  SBY_LIBS="${stdcell_lib} ${sram_lib}" SBY_NETLIST="${netlist}" SBY_SDC=syn/constraint.sdc \
    SBY_VCD="${vcd}" SBY_POWER="${out}/${name}.txt" \
    nice -n 10 sta -no_init -exit syn/power.tcl >"${out}/${name}.sta.log" 2>&1 ||
    fail "OpenSTA stopped, see ${out}/${name}.sta.log"
  grep -q "^Annotated [1-9][0-9]* pin activities" "${out}/${name}.sta.log" ||
    fail "OpenSTA annotated no pin from ${vcd}, see ${out}/${name}.sta.log"
  ! grep -q "differs from SDC clock period" "${out}/${name}.sta.log" ||
    fail "the clock period of ${vcd} is not the SDC period, see ${out}/${name}.sta.log"

  # ANNOTATED SHARE
  # Below the floor, the figure is mostly OpenSTA's own activity estimate.
  share=$(awk '/^[a-z_]+ +[0-9]+$/ { total += $2; if ($1 == "vcd") vcd = $2 }
    END { if (total > 0) printf "%.1f", 100 * vcd / total }' "${out}/${name}.txt")
  [[ -n "${share}" ]] || fail "no activity annotation counts in ${out}/${name}.txt"
  awk -v s="${share}" -v f="${annotated_floor}" 'BEGIN { exit !(s >= f) }' ||
    fail "${name}, only ${share} % of the cell pins take their activity from ${vcd}" \
      "(floor ${annotated_floor} %)"
  for group in Sequential Combinational Clock Macro Total; do
    grep -q "^${group} " "${out}/${name}.txt" || fail "no ${group} line in ${out}/${name}.txt"
  done
  echo "power: ${name}, occupancy ${occupancy}, ${window} cycles from the start of the test's window"
  echo "power: ${share} % of the cell pins annotated from the VCD"
  grep -E "^[a-z_]+ +[0-9]+$" "${out}/${name}.txt"
  grep -E "^(Group|Sequential|Combinational|Clock|Macro|Total) " "${out}/${name}.txt"
}

pids=()
for entry in "${cases[@]}"; do
  read -r name occupancy <<<"${entry}"
  power_case "${name}" "${occupancy}" >"${out}/${name}.summary" 2>&1 &
  pids+=($!)
done
status=0
for index in "${!cases[@]}"; do
  wait "${pids[index]}" || status=1
  read -r name _ <<<"${cases[index]}"
  cat "${out}/${name}.summary"
done
((status == 0)) || fail "see the lines above"
echo "power: done, reports in ${out}"
