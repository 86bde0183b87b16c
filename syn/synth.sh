#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/.."

export TMPDIR=/tmp
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}"
: "${PDK_ROOT:?PDK_ROOT must point to the PDK}"

out=build/syn
netlist=${out}/results/ihp-sg13g2/sby_top/base/1_2_yosys.v
stdcell_lib=${FLOW_HOME}/platforms/ihp-sg13g2/lib/sg13g2_stdcell
sram_lib=${PDK_ROOT}/ihp-sg13g2/libs.ref/sg13g2_sram/lib/RM_IHPSG13_1P_256x64_c2_bm_bist
mkdir -p "${out}"

# FLOW SYNTHESIS
echo "synth: running the flow synthesis step, log in ${out}/flow.log"
if ! nice -n 19 make -C "${FLOW_HOME}" DESIGN_CONFIG="${PWD}/syn/config.mk" \
  WORK_HOME="${PWD}/${out}" synth >"${out}/flow.log" 2>&1; then
  tail -n 30 "${out}/flow.log"
  echo "synth: FAIL, the flow synthesis step stopped, see ${out}/flow.log"
  exit 1
fi

# PROTECTED WIDTH IN THE RTL
nice -n 19 yosys -q -l "${out}/rtl_hier.log" -p "\
  read_slang -D SYNTHESIS -f rtl/sby_rtl.f rtl/sim/RM_IHPSG13_1P_256x64_c2_bm_bist.sv \
    --top sby_top --keep-hierarchy --blackboxed-module RM_IHPSG13_1P_256x64_c2_bm_bist; \
  hierarchy -check -top sby_top; \
  write_json ${out}/rtl_hier.json" >/dev/null

# NETLIST HIERARCHY
nice -n 19 yosys -q -l "${out}/netlist.log" -p "\
  read_liberty -lib ${stdcell_lib}_typ_1p20V_25C.lib ${sram_lib}_typ_1p20V_25C.lib; \
  read_verilog ${netlist}; \
  hierarchy -check -top sby_top; \
  write_json ${out}/netlist.json" >/dev/null

# CELLS, AREA, FLOPS AND TRIPLICATION
python3 syn/synth_report.py \
  --rtl "${out}/rtl_hier.json" \
  --netlist "${out}/netlist.json" \
  --liberty "${stdcell_lib}_typ_1p20V_25C.lib" "${sram_lib}_typ_1p20V_25C.lib" |
  tee "${out}/summary.txt"

# TIMING AT THE SLOW CORNER
SBY_LIBS="${stdcell_lib}_slow_1p08V_125C.lib ${sram_lib}_slow_1p08V_125C.lib" \
  SBY_NETLIST="${netlist}" SBY_SDC=syn/constraint.sdc SBY_TIMING="${out}/timing.txt" \
  nice -n 19 sta -no_init -exit syn/sta.tcl >"${out}/sta.log" 2>&1 || {
  tail -n 20 "${out}/sta.log"
  echo "synth: FAIL, OpenSTA stopped, see ${out}/sta.log"
  exit 1
}
grep -E "^(worst slack|tns)" "${out}/timing.txt"
echo "synth: done, timing in ${out}/timing.txt"
