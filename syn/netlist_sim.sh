#!/usr/bin/env bash
# Simulates the synthesized netlist: a start from X in Icarus, then top-level tests in Verilator.
# Usage: netlist_sim.sh [--build-only]
set -euo pipefail
cd "$(dirname "$0")/.."

export TMPDIR=/tmp
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}"
: "${PDK_ROOT:?PDK_ROOT must point to the PDK}"

out=build/gls
netlist=build/syn/results/ihp-sg13g2/sby_top/base/1_2_yosys.v
stdcell_lib=${FLOW_HOME}/platforms/ihp-sg13g2/lib/sg13g2_stdcell_typ_1p20V_25C.lib
sram_lib=${PDK_ROOT}/ihp-sg13g2/libs.ref/sg13g2_sram/lib/RM_IHPSG13_1P_256x64_c2_bm_bist_typ_1p20V_25C.lib
cell_verilog=${PDK_ROOT}/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
sram_model=rtl/sim/RM_IHPSG13_1P_256x64_c2_bm_bist.sv
tests=("empty_event 1" "boundary_63 1" "upsets 1")

fail() {
  echo "netlist-sim: FAIL, $*"
  exit 1
}

for tool in iverilog vvp verilator yosys; do
  command -v "${tool}" >/dev/null || fail "${tool} is not on PATH"
done
for file in "${netlist}" "${stdcell_lib}" "${sram_lib}" "${cell_verilog}/sg13g2_stdcell.v" "${cell_verilog}/sg13g2_udp.v"; do
  [[ -f "${file}" ]] || fail "${file} is missing (the netlist comes from make synth)"
done
mkdir -p "${out}"

# RESET FROM X IN ICARUS
# The check needs no Verilator model, so it runs beside the Verilator build,
# which takes over an hour. Its result is read after the build.
reset_check() {
  rm -f "${out}/reset.vvp" "${out}/reset.log"
  nice -n 10 iverilog -g2012 -gno-specify -o "${out}/reset.vvp" rtl/sby_pkg.sv \
    "${cell_verilog}/sg13g2_stdcell.v" "${cell_verilog}/sg13g2_udp.v" "${sram_model}" "${netlist}" \
    dv/gls/tb_gls_reset.sv \
    >"${out}/reset.build.log" 2>&1 || return 1
  nice -n 10 vvp -n "${out}/reset.vvp" >"${out}/reset.log" 2>&1 || true
}
if [[ "${1:-}" != "--build-only" ]]; then
  reset_check &
  reset_pid=$!
fi

# CELL MODELS FOR VERILATOR
# Verilator takes neither the PDK's sequential primitives nor, in useful
# time, half a million cell instances. Yosys therefore models the cells from
# their Liberty functions and flattens them into the unit modules, joining
# names with a slash so that the VCD names match the netlist pins. The
# gating cell has no Liberty function and the SRAM is a macro, so both stay
# instances of their own models. Every net is traced, the synthesized ones
# with a leading underscore too, so that the power run finds them.
stale=yes
if [[ -f "${out}/top/Vtb_top" ]]; then
  stale=$(find "${netlist}" dv/tb dv/model dv/gls -newer "${out}/top/Vtb_top" | head -n 1)
fi
if [[ -n "${stale}" ]]; then
  nice -n 10 yosys -q -l "${out}/flat.log" -p "read_liberty -ignore_miss_func ${stdcell_lib}; \
    read_liberty -lib ${sram_lib}; read_verilog -sv -lib dv/gls/sg13g2_slgcp_1.sv; \
    read_verilog ${netlist}; hierarchy -check -top sby_top; flatten -separator / -noscopeinfo; \
    write_verilog -noattr ${out}/sby_top_flat.v" >/dev/null || fail "Yosys could not flatten the netlist"
  echo "netlist-sim: building tb_top on the netlist, log in ${out}/top.build.log"
  rm -f "${out}/top/Vtb_top"
  nice -n 10 verilator --cc --exe --main --assert --timing --trace --trace-underscore -j 2 \
    -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique -DSBY_NETLIST +incdir+dv/gls \
    -CFLAGS "-O0 -I${PWD}/dv/model" -Mdir "${out}/top" rtl/sby_pkg.sv dv/gls/sg13g2_slgcp_1.sv \
    "${sram_model}" "${out}/sby_top_flat.v" -f dv/tb/sim.f dv/gls/sby_gls_probe.sv --top-module tb_top \
    >"${out}/top.build.log" 2>&1 || {
    tail -n 20 "${out}/top.build.log"
    fail "Verilator stopped, see ${out}/top.build.log"
  }

  # The C++ is compiled after Verilator has exited, not by its own --build.
  # Verilator keeps the whole flat model in memory while it waits, and the
  # two together reached the kernel's out-of-memory handler on this netlist.
  nice -n 10 make -C "${out}/top" -f Vtb_top.mk -j 2 OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 \
    >>"${out}/top.build.log" 2>&1 || {
    tail -n 20 "${out}/top.build.log"
    fail "the C++ build of the netlist testbench stopped, see ${out}/top.build.log"
  }
fi
[[ "${1:-}" == "--build-only" ]] && exit 0

# Icarus prints a message for each conditional edge path of the cell models.
# Timing is off here, so those lines are left out of the error output.
wait "${reset_pid}" || {
  grep -v "sorry: ifnone with an edge-sensitive path" "${out}/reset.build.log" | tail -n 20
  fail "Icarus could not build the reset check, see ${out}/reset.build.log"
}
grep "^cycle\|^GLS RESET" "${out}/reset.log" | tail -n 5
grep -q "^GLS RESET PASS" "${out}/reset.log" || fail "reset from X, see ${out}/reset.log"

# TOP-LEVEL TESTS ON THE NETLIST
for entry in "${tests[@]}"; do
  read -r name seed <<<"${entry}"
  log=${out}/${name}_s${seed}.log
  nice -n 10 "${out}/top/Vtb_top" +TEST="${name}" +SEED="${seed}" +verilator+rand+reset+2 \
    +verilator+seed+"${seed}" >"${log}" 2>&1 || true
  grep -q "^TEST ${name} PASS" "${log}" || {
    tail -n 5 "${log}"
    fail "test ${name} seed ${seed} on the netlist, see ${log}"
  }
  echo "netlist-sim: TEST ${name} seed ${seed} PASS on the netlist"
done
echo "netlist-sim: PASS"
