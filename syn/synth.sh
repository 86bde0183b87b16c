#!/usr/bin/env bash
# Usage: synth.sh [--reports-only]
set -euo pipefail
cd "$(dirname "$0")/.."

export TMPDIR=/tmp
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}"
: "${PDK_ROOT:?PDK_ROOT must point to the PDK}"

out=build/syn
netlist=${out}/results/ihp-sg13g2/sby_top/base/1_2_yosys.v
platform=${FLOW_HOME}/platforms/ihp-sg13g2
stdcell_lib=${platform}/lib/sg13g2_stdcell
sram=RM_IHPSG13_1P_256x64_c2_bm_bist
sram_dir=${PDK_ROOT}/ihp-sg13g2/libs.ref/sg13g2_sram
sram_lib=${sram_dir}/lib/${sram}
dont_use="sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2"
repair_minutes=${SBY_REPAIR_MINUTES:-120}
mkdir -p "${out}"

fail() {
  echo "synth: FAIL, $*"
  exit 1
}

# FLOW SYNTHESIS
# Every unit of the top, and every module a unit instantiates, keeps its own
# module, so ABC maps one module at a time and the report can give cells per
# unit. The hierarchical optimization
# carries constants and unread ports across the kept boundaries, which the
# flat run did by flattening.
if [[ "${1:-}" != "--reports-only" ]]; then
  echo "synth: running the flow synthesis step, log in ${out}/flow.log"
  if ! nice -n 10 make -C "${FLOW_HOME}" DESIGN_CONFIG="${PWD}/syn/config.mk" \
    WORK_HOME="${PWD}/${out}" SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=2000 SYNTH_OPT_HIER=1 \
    SYNTH_CANONICALIZE_TCL="${PWD}/syn/synth_keep.tcl" synth >"${out}/flow.log" 2>&1; then
    tail -n 30 "${out}/flow.log"
    fail "the flow synthesis step stopped, see ${out}/flow.log"
  fi
fi
[[ -f "${netlist}" ]] || fail "${netlist} is missing"

# PROTECTED WIDTH IN THE RTL
nice -n 10 yosys -q -l "${out}/rtl_hier.log" -p "\
  read_slang -D SYNTHESIS -f rtl/sby_rtl.f rtl/sim/${sram}.sv \
    --top sby_top --keep-hierarchy --blackboxed-module ${sram}; \
  hierarchy -check -top sby_top; \
  write_json ${out}/rtl_hier.json" >/dev/null

# NETLIST HIERARCHY
nice -n 10 yosys -q -l "${out}/netlist.log" -p "\
  read_liberty -lib ${stdcell_lib}_typ_1p20V_25C.lib ${sram_lib}_typ_1p20V_25C.lib; \
  read_verilog ${netlist}; \
  hierarchy -check -top sby_top; \
  write_json ${out}/netlist.json" >/dev/null

# CELLS, AREA, FLOPS, TRIPLICATION AND UNITS
python3 syn/synth_report.py \
  --rtl "${out}/rtl_hier.json" \
  --netlist "${out}/netlist.json" \
  --liberty "${stdcell_lib}_typ_1p20V_25C.lib" "${sram_lib}_typ_1p20V_25C.lib" |
  tee "${out}/summary.txt"

# TIMING BEFORE BUFFERING
# The synthesis inserts no buffers on flop outputs, so nets of fanout 500 and
# more make this figure far worse than the block. It is kept to show what the
# buffering changes, and it is not a timing result.
SBY_LIBS="${stdcell_lib}_slow_1p08V_125C.lib ${sram_lib}_slow_1p08V_125C.lib" \
  SBY_NETLIST="${netlist}" SBY_SDC=syn/constraint.sdc SBY_TIMING="${out}/timing_unbuffered.txt" \
  nice -n 10 sta -no_init -exit syn/sta.tcl >"${out}/sta.log" 2>&1 || {
  tail -n 20 "${out}/sta.log"
  fail "OpenSTA stopped, see ${out}/sta.log"
}
before=$(awk '/^worst slack/ {print $NF}' "${out}/timing_unbuffered.txt")
[[ -n "${before}" ]] || fail "no worst slack in ${out}/timing_unbuffered.txt"

# TIMING AFTER BUFFERING
# OpenROAD buffers and sizes the netlist as the flow would before placement,
# then times it at the slow corner with zero wire load and an ideal clock.
echo "synth: buffering and timing the netlist, log in ${out}/repair.log"
SBY_TOP=sby_top SBY_NETLIST="${netlist}" SBY_SDC=syn/constraint.sdc PLATFORM_DIR="${platform}" \
  SBY_LEFS="${platform}/lef/sg13g2_tech.lef ${platform}/lef/sg13g2_stdcell.lef ${sram_dir}/lef/${sram}.lef" \
  SBY_LIBS="${stdcell_lib}_slow_1p08V_125C.lib ${sram_lib}_slow_1p08V_125C.lib" \
  SBY_DONT_USE="${dont_use}" SBY_TIMING="${out}/timing.txt" SBY_REPAIR_TNS=100 SBY_PATHS=200 \
  timeout "${repair_minutes}m" nice -n 10 openroad -no_init -no_splash -exit syn/repair_timing.tcl \
  >"${out}/repair.log" 2>&1 || {
  tail -n 20 "${out}/repair.log"
  fail "the OpenROAD repair stopped or ran past ${repair_minutes} minutes, see ${out}/repair.log"
}
for line in "after buffering worst slack" "after buffering tns" "after buffering failing endpoints" \
  "after buffering reset worst slack" "instances"; do
  grep -q "^${line} " "${out}/timing.txt" || fail "no '${line}' line in ${out}/timing.txt"
done

echo
echo "setup timing at 12.5 ns, slow corner, before placement"
echo "before buffering, reset excluded: worst slack ${before} ns, tns $(awk '/^tns/ {print $NF}' \
  "${out}/timing_unbuffered.txt") ns (not a timing result)"
awk '/^after buffering/ || /^instances/' "${out}/timing.txt"
echo "failing paths listed $(grep -c "^path " "${out}/timing.txt" || true)"
after=$(awk '/^after buffering worst slack/ {print $NF}' "${out}/timing.txt")
if awk -v s="${after}" 'BEGIN { exit !(s < 0) }'; then
  echo "synth: setup VIOLATED after buffering, worst slack ${after} ns"
else
  echo "synth: setup met after buffering, worst slack ${after} ns"
fi
echo "synth: done, paths in ${out}/timing.txt"
