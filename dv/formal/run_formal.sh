#!/usr/bin/env bash
# Runs every task of every dv/formal/*/*.sby and prints one line per task and the summary line.
# Usage, from the repository root: bash dv/formal/run_formal.sh [TIMEOUT_SECONDS]
set -u
root=$(pwd)
limit=${1:-600}
out="${root}/build/formal"
mkdir -p "${out}"
export TMPDIR=/tmp
pass=0
fail=0

# Checks in order of value, then any others
order="trigger_mgr tmr_reg lane_distributor cmd_decoder eoc_buffer"
files=()
for check in ${order}; do
  [[ -f "${root}/dv/formal/${check}/${check}.sby" ]] && files+=("${root}/dv/formal/${check}/${check}.sby")
done
for sbyfile in "${root}"/dv/formal/*/*.sby; do
  [[ " ${order} " == *" $(basename "${sbyfile}" .sby) "* ]] || files+=("${sbyfile}")
done

# Every task runs in its own work folder, so up to FORMAL_JOBS of them run at once.
jobs=${FORMAL_JOBS:-$(nproc)}
names=()
kinds=()

run_task() {
  local dir=$1 name=$2 work=$3
  shift 3
  (cd "${dir}" && timeout "${limit}" sby -f -d "${work}" "$@") >"${out}/${name//\//_}.log" 2>&1
  echo $? >"${out}/${name//\//_}.rc"
}

for sbyfile in "${files[@]}"; do
  dir=$(dirname "${sbyfile}")
  check=$(basename "${sbyfile}" .sby)
  tasks=$(cd "${dir}" && sby --dumptasks "$(basename "${sbyfile}")" 2>/dev/null)
  [[ -z "${tasks}" ]] && tasks="-"
  for task in ${tasks}; do
    name="${check}"
    args=()
    if [[ "${task}" != "-" ]]; then
      name="${check}/${task}"
      args=("${task}")
    fi
    work="${out}/${name//\//_}"

    # Proof kind and depth from the task's own options
    cfg=$(cd "${dir}" && sby --dumpcfg "$(basename "${sbyfile}")" "${args[@]}" 2>/dev/null)
    mode=$(awk '/^\[options\]/{o=1;next} /^\[/{o=0} o && $1=="mode"{print $2}' <<<"${cfg}")
    depth=$(awk '/^\[options\]/{o=1;next} /^\[/{o=0} o && $1=="depth"{print $2}' <<<"${cfg}")
    engine=$(awk '/^\[engines\]/{o=1;next} /^\[/{o=0} o && NF && $1 !~ /^#/{print; exit}' <<<"${cfg}")
    depth=${depth:-20}
    case "${mode}:${engine}" in
      prove:abc*pdr*) kind="unbounded (pdr)" ;;
      prove:*) kind="unbounded (k-induction, depth ${depth})" ;;
      bmc:*) kind="bmc depth ${depth}" ;;
      cover:*) kind="cover depth ${depth}" ;;
      *) kind="${mode} depth ${depth}" ;;
    esac
    names+=("${name}")
    kinds+=("${kind}")

    rm -rf "${work}" "${out}/${name//\//_}.rc"
    while [[ $(jobs -r | wc -l) -ge ${jobs} ]]; do wait -n; done
    run_task "${dir}" "${name}" "${work}" "$(basename "${sbyfile}")" "${args[@]}" &
  done
done
wait

for index in "${!names[@]}"; do
  name=${names[${index}]}
  kind=${kinds[${index}]}
  work="${out}/${name//\//_}"
  rc=$(cat "${out}/${name//\//_}.rc" 2>/dev/null || echo 255)
  status=$(cat "${work}/status" 2>/dev/null | awk '{print $1}')
  if [[ ${rc} -eq 0 && "${status}" == "PASS" ]]; then
    echo "PASS ${name} ${kind}"
    pass=$((pass + 1))
  else
    if [[ ${rc} -eq 124 ]]; then
      reason="timeout after ${limit} s"
    else
      reason=$(grep -m1 -E 'failed assertion|unreached cover|ERROR' "${out}/${name//\//_}.log" |
        sed -E 's/^SBY [0-9:]+ \[[^]]*\] //; s/summary: *//' | cut -c1-160)
      reason=${reason:-${status:-no status}}
      [[ "${status}" == "UNKNOWN" ]] && reason="undecided, ${reason}"
    fi
    echo "FAIL ${name} ${kind}: ${reason}"
    fail=$((fail + 1))
  fi
done

echo "${pass} passed, ${fail} failed"
[[ ${fail} -eq 0 ]]
