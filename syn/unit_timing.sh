#!/usr/bin/env bash
# Usage: unit_timing.sh [unit ...]
set -uo pipefail
cd "$(dirname "$0")/.."
export TMPDIR=/tmp
: "${PDK_ROOT:?PDK_ROOT must point to the PDK}"
units=("$@")
[[ ${#units[@]} -eq 0 ]] && units=(sby_event_builder sby_eoc_buffer sby_col_seq sby_hitmap_encoder
  sby_tot_packer sby_stream_assembler sby_block_splitter sby_lane_distributor sby_lane_framer
  sby_trigger_mgr sby_regs sby_cmd_decoder sby_skid_buffer sby_power_ctrl)
sram=RM_IHPSG13_1P_256x64_c2_bm_bist
export LIB=${PDK_ROOT}/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
export SRAMLIB=${PDK_ROOT}/ihp-sg13g2/libs.ref/sg13g2_sram/lib/${sram}_slow_1p08V_125C.lib
dont_use="-dont_use sg13g2_lgcp_1 -dont_use sg13g2_sighold -dont_use sg13g2_slgcp_1 -dont_use sg13g2_dfrbp_2"
status=0

# EACH UNIT ALONE
# Synthesized with the slow-corner library and timed against its port budgets.
for unit in "${units[@]}"; do
  out=build/unit_timing/${unit}
  mkdir -p "${out}"
  rm -f "${out}/ports.txt" "${out}/sta.txt"
  printf 'set_driving_cell sg13g2_buf_4\nset_load 6.0\n' >"${out}/abc.constr"
  if ! nice -n 10 yosys -q -l "${out}/yosys.log" -p "
    read_liberty -lib ${LIB}
    read_slang -D SYNTHESIS -D SBY_ASIC -f rtl/sby_rtl.f rtl/sim/${sram}.sv --top ${unit} --blackboxed-module ${sram}
    hierarchy -check -top ${unit}
    synth -top ${unit} -flatten
    dfflibmap -liberty ${LIB} ${dont_use}
    abc -D 12500 -liberty ${LIB} ${dont_use} -constr ${out}/abc.constr
    setundef -zero
    hilomap -singleton -hicell sg13g2_tiehi L_HI -locell sg13g2_tielo L_LO
    splitnets -ports
    opt_clean
    setparam -unset ADDR_W -unset DATA_W -unset WORDS t:${sram}
    write_verilog -noattr -noexpr ${out}/netlist.v" >/dev/null 2>&1; then
    echo "${unit}: FAIL, synthesis stopped, see ${out}/yosys.log"
    status=1
    continue
  fi
  NET=${out}/netlist.v UNIT=${unit} PORTS=${out}/ports.txt nice -n 10 \
    sta -no_init -exit syn/unit_timing.tcl >"${out}/sta.txt" 2>&1
  slack=$(awk '/^worst slack/ {print $NF}' "${out}/sta.txt")
  if [[ -z ${slack} || ! -s ${out}/ports.txt ]]; then
    echo "${unit}: FAIL, no slack or no port classes, see ${out}/sta.txt"
    status=1
    continue
  fi
  verdict=met
  awk -v s="${slack}" 'BEGIN { exit !(s < 0) }' && { verdict=VIOLATED; status=1; }
  echo "${unit}: worst setup slack ${slack} ns at 12.5 ns (${verdict}), paths in ${out}/sta.txt"
done

# CONNECTIONS BETWEEN UNITS
# Reads the port classes of every unit timed so far, in this run or an earlier one.
python3 syn/port_budgets.py || status=1
exit ${status}
