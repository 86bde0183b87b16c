#!/usr/bin/env bash
# Usage: unit_timing.sh [unit ...]
set -uo pipefail
cd "$(dirname "$0")/.."
export TMPDIR=/tmp
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}"
: "${PDK_ROOT:?PDK_ROOT must point to the PDK}"
units=("$@")
[[ ${#units[@]} -eq 0 ]] && units=(sby_event_builder sby_eoc_buffer sby_col_seq sby_hitmap_encoder
  sby_tot_packer sby_stream_assembler sby_block_splitter sby_lane_distributor sby_lane_framer
  sby_trigger_mgr sby_regs sby_status_capture sby_cmd_decoder sby_skid_buffer sby_tot_hist sby_power_ctrl
  sby_self_trigger sby_timestamp sby_agg_input)
sram=RM_IHPSG13_1P_256x64_c2_bm_bist
platform=${FLOW_HOME}/platforms/ihp-sg13g2
sram_dir=${PDK_ROOT}/ihp-sg13g2/libs.ref/sg13g2_sram
export LIB=${PDK_ROOT}/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
export SRAMLIB=${sram_dir}/lib/${sram}_slow_1p08V_125C.lib
dont_use_cells="sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2"
dont_use=$(printf -- '-dont_use %s ' ${dont_use_cells})
repair_minutes=${SBY_REPAIR_MINUTES:-60}
number='^-?[0-9]+(\.[0-9]+)?$'
status=0

# EACH UNIT ALONE
# Synthesized with the slow-corner library, timed against its port budgets,
# then buffered and sized by OpenROAD as in make synth and timed again.
for unit in "${units[@]}"; do
  out=build/unit_timing/${unit}
  mkdir -p "${out}"
  rm -f "${out}/ports.txt" "${out}/sta.txt" "${out}/repair.log" "${out}/timing.txt"
  start=${SECONDS}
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

  # BEFORE SIZING
  NET=${out}/netlist.v UNIT=${unit} PORTS=${out}/ports.txt nice -n 10 \
    sta -no_init -exit syn/unit_timing.tcl >"${out}/sta.txt" 2>&1
  code=$?
  before=$(awk '/^worst slack/ {print $NF}' "${out}/sta.txt")
  before_path=$(awk '/^worst path/ {print $3, "to", $4}' "${out}/sta.txt")
  cells=$(awk '/^instances/ {print $NF}' "${out}/sta.txt")
  if [[ ${code} -ne 0 || ! ${before} =~ ${number} || ! ${cells} =~ ${number} || -z ${before_path} || ! -s ${out}/ports.txt ]]; then
    echo "${unit}: FAIL, no slack, path, cell count or port classes before sizing, see ${out}/sta.txt"
    status=1
    continue
  fi

  # AFTER SIZING
  # The same repair as make synth, with the unit's own budgets. The reset is
  # buffered by then, so it is timed here.
  repair_start=${SECONDS}
  DESIGN_NAME=${unit} SBY_TOP=${unit} SBY_NETLIST=${out}/netlist.v SBY_SDC=syn/constraint.sdc \
    PLATFORM_DIR="${platform}" SBY_DONT_USE="${dont_use_cells}" \
    SBY_LEFS="${platform}/lef/sg13g2_tech.lef ${platform}/lef/sg13g2_stdcell.lef ${sram_dir}/lef/${sram}.lef" \
    SBY_LIBS="${LIB} ${SRAMLIB}" SBY_TIMING=${out}/timing.txt SBY_REPAIR_TNS=100 SBY_PATHS=20 \
    timeout "${repair_minutes}m" nice -n 10 openroad -no_init -no_splash -exit syn/repair_timing.tcl \
    >"${out}/repair.log" 2>&1
  code=$?
  after=$(awk '/^after buffering worst slack/ {print $NF}' "${out}/timing.txt" 2>/dev/null)
  after_path=$(awk '/^after buffering worst path/ {print $5, "to", $6}' "${out}/timing.txt" 2>/dev/null)
  reset=$(awk '/^after buffering reset worst slack/ {print $NF}' "${out}/timing.txt" 2>/dev/null)
  instances=$(awk '/^instances/ {print $NF}' "${out}/timing.txt" 2>/dev/null)
  if [[ ${code} -ne 0 || ! ${after} =~ ${number} || ! ${reset} =~ ${number} || ! ${instances} =~ ${number} \
    || -z ${after_path} ]]; then
    echo "${unit}: FAIL, the repair stopped, ran past ${repair_minutes} minutes or left no figures, see ${out}/repair.log"
    status=1
    continue
  fi

  verdict=met
  awk -v s="${after}" 'BEGIN { exit !(s < 0) }' && { verdict=VIOLATED; status=1; }
  echo "${unit}: worst setup slack ${after} ns at 12.5 ns after sizing (${verdict}), ${after_path}," \
    "reset ${reset} ns, $((instances - cells)) instances added, repair $((SECONDS - repair_start)) s of $((SECONDS - start)) s"
  echo "${unit}: before sizing ${before} ns, reset not timed, ${before_path}, paths in ${out}"
done

# CONNECTIONS BETWEEN UNITS
# Reads the port classes of every unit timed so far, in this run or an earlier one.
python3 syn/port_budgets.py || status=1
exit ${status}
