#!/usr/bin/env bash
# Applies each planted fault of mutants.tsv to a copy of the RTL and runs its test.
# A mutant is killed when its test fails; a build error is not a kill.
set -u
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
waived=dv/mutants/waived.txt
units=$(grep -v '^#' dv/mutants/active_units.txt 2>/dev/null)
root=build/mutants
jobs=${MUTANT_JOBS:-4}
mkdir -p "${root}"
: >"${root}/results.txt"

run_one() {
  local id=$1 file=$2 line=$3 test=$4 old=$5 new=$6
  local dir=${root}/${id}
  local unit=${test#unit_}
  local top=tb_${unit}
  local files="dv/unit/${unit}/files.f"
  local args=""
  if [[ ${test} == top_* ]]; then
    top=tb_top
    files=dv/tb/sim.f
    args="+TEST=${test#top_}"
  fi
  rm -rf "${dir}"
  mkdir -p "${dir}"
  cp -r rtl dv "${dir}/"
  local current
  current=$(sed -n "${line}p" "${dir}/${file}" | sed 's/^[[:space:]]*//;s/[[:space:]]*$//')
  if [[ "${current}" != "${old}" ]]; then
    echo "GONE ${id}"
    return
  fi
  python3 - "${dir}/${file}" "${line}" "${new}" <<'PY'
import sys
path, number, new = sys.argv[1], int(sys.argv[2]), sys.argv[3]
lines = open(path).read().split("\n")
old = lines[number - 1]
lines[number - 1] = old[: len(old) - len(old.lstrip())] + new
open(path, "w").write("\n".join(lines))
PY
  if ! (cd "${dir}" && verilator --binary --assert --timing -j 2 -Wno-fatal --x-assign unique \
    --x-initial unique -CFLAGS "-O0 -I${PWD}/dv/model" -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
    -Mdir obj -f rtl/sby_sim.f \
    -f "${files}" --top-module "${top}") >"${dir}/build.log" 2>&1; then
    echo "BUILD-ERROR ${id}"
    return
  fi
  local status=SURVIVED
  for seed in 1 2; do
    timeout 600 "${dir}/obj/V${top}" +verilator+rand+reset+2 "+verilator+seed+${seed}" \
      "+SEED=${seed}" ${args} >"${dir}/run_${seed}.log" 2>&1
    local rc=$?
    if [[ ${rc} -ne 0 ]] || grep -q "^TEST .* FAIL" "${dir}/run_${seed}.log"; then
      status=KILLED
      break
    fi
  done
  echo "${status} ${id} (${test})"
}

while IFS=$'\t' read -r id file line test kind old new; do
  [[ -z "${id}" || "${id}" == \#* ]] && continue
  if ! grep -qx "${test}" <<<"${units}"; then
    echo "SKIP ${id}: ${test} is not yet an active mutant test" | tee -a "${root}/results.txt"
    continue
  fi
  while [[ $(jobs -r | wc -l) -ge ${jobs} ]]; do wait -n; done
  run_one "${id}" "${file}" "${line}" "${test}" "${old}" "${new}" >>"${root}/results.txt" &
done <"${table}"
wait
sort "${root}/results.txt"
killed=$(grep -c '^KILLED' "${root}/results.txt")
survived=$(grep -c '^SURVIVED' "${root}/results.txt")
broken=$(grep -c '^BUILD-ERROR' "${root}/results.txt")
gone=$(grep -c '^GONE' "${root}/results.txt")
unwaived=0
for id in $(grep '^SURVIVED' "${root}/results.txt" | awk '{print $2}'); do
  grep -q "^${id}[[:space:]]" "${waived}" 2>/dev/null || unwaived=$((unwaived + 1))
done
echo "mutants: ${killed} killed, ${survived} survived (${unwaived} not waived), ${broken} build errors, ${gone} lines gone"
[[ ${unwaived} -eq 0 && ${broken} -eq 0 && ${gone} -eq 0 ]]
