#!/usr/bin/env bash
# Usage, from anywhere in the repository: bash dv/formal/event_builder/select_equiv.sh OLD_COMMIT
# Compares the select of OLD_COMMIT (gold) with the select in rtl/ (gate) at every size in SIZES.
# GATE_RTL names another folder for the gate, BUILD_DIR another output folder, TIMEOUT
# bounds each run in seconds, and VIEW_RULES=0 leaves the view inputs free.
set -u
if [[ $# -ne 1 ]]; then
  echo "usage: $0 OLD_COMMIT" >&2
  exit 2
fi
old=$1
here=$(cd "$(dirname "$0")" && pwd)
root=$(git -C "${here}" rev-parse --show-toplevel)
gate_rtl=${GATE_RTL:-${root}/rtl}
sizes=${SIZES:-"2 8"}
limit=${TIMEOUT:-7200}
view_rules=${VIEW_RULES:-1}
out=${BUILD_DIR:-${root}/build/select_eqy}
files="sby_pkg sby_event_walk sby_event_select"
export TMPDIR=/tmp

mkdir -p "${out}"
gate_rtl=$(cd "${gate_rtl}" && pwd) || exit 1
out=$(cd "${out}" && pwd)

# GOLD AND GATE SOURCES
rm -rf "${out}/gold" "${out}/gate"
mkdir "${out}/gold" "${out}/gate"
for file in ${files}; do
  if ! git -C "${root}" show "${old}:rtl/${file}.sv" >"${out}/gold/${file}.sv"; then
    echo "FAIL: rtl/${file}.sv not found at ${old}"
    exit 1
  fi
  if ! cp "${gate_rtl}/${file}.sv" "${out}/gate/"; then
    echo "FAIL: ${gate_rtl}/${file}.sv not found"
    exit 1
  fi
done
echo "gold: $(git -C "${root}" rev-parse --short "${old}")  gate: ${gate_rtl}"

# VIEW RULES
# The EoC buffer shows a valid prefix of its entries, and a flag-only entry
# always ends its segment. Both selects rely on these rules (the walk's
# region flags are a unary count only under them), so they are assumed on
# the inputs of both copies. They are bound into the select to keep its
# register names at the top.
rules=""
if [[ "${view_rules}" != "0" ]]; then
  rules="select_equiv_rules.sv"
  cat >"${out}/${rules}" <<'SV'
module select_equiv_rules
  import sby_pkg::*;
#(
    parameter int unsigned NUM_GROUPS = 2
) (
    input logic       [NUM_GROUPS-1:0][EOC_VIEW-1:0] i_ent_valid,
    input sby_entry_t [NUM_GROUPS-1:0][EOC_VIEW-1:0] i_ent
);

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int j = 0; j < EOC_VIEW; j++) begin
        if (j > 0) begin
          assume (!i_ent_valid[g][j] || i_ent_valid[g][j-1]);
        end
        assume (!i_ent_valid[g][j] || !i_ent[g][j].flag_only || i_ent[g][j].seg_end);
      end
    end
  end

endmodule

bind sby_event_select select_equiv_rules #(
    .NUM_GROUPS(NUM_GROUPS)
) u_rules (
    .i_ent_valid(i_ent_valid),
    .i_ent      (i_ent)
);
SV
  echo "inputs: EoC view rules assumed (valid prefix, flag-only entry ends its segment)"
else
  echo "inputs: free"
fi

# COUNTEREXAMPLE
# Both copies have their flops turned into state inputs and next-state
# outputs, and SAT looks for one cycle in which any output differs under the
# same view rules. The state is free, so it need not be reachable from reset.
counterexample() {
  local size=$1
  local cex="${out}/cex_${size}"
  rm -rf "${cex}"
  mkdir "${cex}"
  for side in gold gate; do
    cat >>"${cex}/cex.ys" <<YS
read_slang -D SYNTHESIS -G NUM_GROUPS=${size} ../${side}/sby_pkg.sv ../${side}/sby_event_walk.sv ../${side}/sby_event_select.sv ${rules:+../${rules}} --top sby_event_select
prep -top sby_event_select
flatten
chformal -lower
dffunmap
opt_clean
rename -hide w:* t:*dff* %co:+[Q] w:* %i %d
expose -evert-dff -sep _ t:*dff*
rename sby_event_select ${side}
design -stash ${side}
YS
  done
  cat >>"${cex}/cex.ys" <<YS
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_outputs -ignore_gold_x gold gate miter
hierarchy -top miter
sat -set-assumes -prove trigger 0 -show-inputs -show-outputs -dump_json cex.json miter
YS
  (cd "${cex}" && timeout "${limit}" nice -n 10 yosys -q -l cex.log cex.ys) >/dev/null 2>&1
  if [[ ! -s "${cex}/cex.json" ]]; then
    echo "  no counterexample, see ${cex}/cex.log"
    return
  fi
  python3 - "${cex}/cex.json" "${size}" <<'PY'
import json
import sys

signals = {}
for entry in json.load(open(sys.argv[1]))["signal"]:
    wave = entry["wave"]
    signals[entry["name"]] = entry["data"][0] if wave[0] == "=" else wave[0]
groups = int(sys.argv[2])


def show(bits):
    return f"{int(bits, 2):#x}" if set(bits) <= {"0", "1"} else bits


# The output ports that a flop drives get their own copies of the flop's
# ports from expose, which repeat the register's and are left out.
for name in list(signals):
    if name.startswith(("in_o_", "gold_o_", "gate_o_")) and name.endswith(("_q", "_d")):
        del signals[name]

# State and inputs
print("  counterexample, state and inputs of the failing cycle:")
for name in sorted(n for n in signals if n.startswith("in_") and n.endswith("_q")):
    print(f"    {name[3:-2]} = {show(signals[name])}")
others = ("in_i_ent", "in_i_ent_valid")
for name in sorted(n for n in signals if n.startswith("in_i_") and n not in others):
    print(f"    {name[3:]} = {show(signals[name])}")

# Views, entry 0 first, with the ITAGL and the two flags
itag_w = len(signals["in_i_alloc_ptr"])
valid = signals["in_i_ent_valid"][::-1]
view = len(valid) // groups
ent = signals["in_i_ent"]
width = len(ent) // (groups * view)
for g in range(groups):
    shown = []
    for j in range(view):
        index = g * view + j
        bits = ent[len(ent) - (index + 1) * width:len(ent) - index * width]
        mark = "v" if valid[index] == "1" else "-"
        shown.append(f"{mark} itag {show(bits[:itag_w])} flag_only {bits[itag_w]} seg_end {bits[-1]}")
    print(f"    i_ent[{g}]: " + " | ".join(shown))

# Differences
print("  outputs and next state that differ (gold / gate, first differing bits):")
for name in sorted(n for n in signals if n.startswith("gold_") and not n.endswith("_c")):
    gold = signals[name]
    gate = signals.get("gate_" + name[5:], "")
    if gold != gate and len(gold) == len(gate):
        diff = [len(gold) - 1 - i for i in range(len(gold)) if gold[i] != gate[i]]
        print(f"    {name[5:]}: {show(gold)} / {show(gate)}, bits {sorted(diff)[:16]}")
PY
}

# GOLD AND GATE BLOCKS
# One block per side, alike but for the side's name. Only the ports and the
# listed state registers keep their names, and the count of 18 catches a
# register that was renamed or lost in either copy.
side_block() {
  local side=$1 size=$2
  local state="w:head_r w:group_r w:started_r w:last_r w:trunc_r w:stream_open_r w:count_r"
  state+=" w:snap_*_r w:clear_pending_r w:boundary_r w:valid_r w:beat_r w:itag_r w:seg_last_r"
  state+=" w:eps_r w:limit_r"
  cat <<YS
# ${side^^}
read_slang -D SYNTHESIS -G NUM_GROUPS=${size} ${side}/sby_pkg.sv ${side}/sby_event_walk.sv ${side}/sby_event_select.sv ${rules} --top sby_event_select
prep -top sby_event_select
flatten
chformal -lower
opt_clean
select -set state ${state}
tee -q -o rules_${side}_${size}.txt select -list t:\$assume
tee -q -o extra_flops_${side}_${size}.txt select -list t:*dff* %co:+[Q] w:* %i @state %d
rename -hide w:* @state %d
rename -hide c:*
select -assert-count 18 @state
rename sby_event_select ${side}
design -stash ${side}

YS
}

# RUNS
status=0
for size in ${sizes}; do
  script="${out}/select_equiv_${size}.ys"
  log="${out}/select_equiv_${size}.log"
  : >"${script}"
  for side in gold gate; do
    side_block "${side}" "${size}" >>"${script}"
  done
  cat "${here}/select_equiv.ys" >>"${script}"
  rm -f "${out}"/extra_flops_{gold,gate}_"${size}".txt "${out}"/rules_{gold,gate}_"${size}".txt
  start=$(date +%s)
  (cd "${out}" && timeout "${limit}" nice -n 10 yosys -q -l "${log}" "${script}") >/dev/null 2>&1
  rc=$?
  seconds=$(($(date +%s) - start))

  # A pass needs a clean exit and the proof line, anything else fails
  assumed=$(cat "${out}"/rules_{gold,gate}_"${size}".txt 2>/dev/null | wc -l)
  if [[ -n "${rules}" && ${rc} -eq 0 && ${assumed} -eq 0 ]]; then
    verdict="FAIL (no view rule reached the proof)"
    status=1
  elif [[ ${rc} -eq 0 ]] && grep -q "Equivalence successfully proven" "${log}"; then
    verdict="PASS"
  elif [[ ${rc} -eq 124 ]]; then
    verdict="FAIL (timeout after ${limit} s)"
    status=1
  elif grep -q "unproven \$equiv cells" "${log}"; then
    verdict="FAIL (not equivalent or not proven)"
    status=1
  else
    verdict="FAIL (yosys exit ${rc})"
    status=1
  fi
  echo "NUM_GROUPS=${size}: ${verdict}, ${seconds} s, log ${log}"

  # Unmatched flops and unproven points
  for side in gold gate; do
    extra="${out}/extra_flops_${side}_${size}.txt"
    if [[ -s "${extra}" ]]; then
      echo "  ${side} flops outside the matched state: $(tr '\n' ' ' <"${extra}")"
    fi
  done
  if [[ "${verdict}" != "PASS" ]]; then
    grep -E "^ +Unproven \\\$equiv|ERROR" "${log}" | head -20 | sed 's/^ */  /'
  fi
  if [[ "${verdict}" == "FAIL (not equivalent or not proven)" ]]; then
    counterexample "${size}"
  fi
done
exit "${status}"
