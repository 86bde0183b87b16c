#!/usr/bin/env bash
# Line, branch and cover-point coverage over the runs of make test.
set -u -o pipefail
cd "$(dirname "$0")/../.."

COV=build/cov
list=build/tests.list
if [[ ! -s ${list} || ! -d ${COV}/dat ]]; then
  echo "coverage: no test runs with coverage data, make coverage runs them through make test"
  exit 1
fi
mkdir -p "${COV}/logs"

# DATA
# Every passing run must leave data. A failing run leaves none, and make test reports it.
missing=0
failed_runs=0
while read -r name _; do
  [[ -z ${name} || ${name} == model ]] && continue
  log=build/logs/${name}.log
  rc=$(cat "build/logs/${name}.rc" 2>/dev/null || echo 255)
  if [[ ${rc} -eq 0 ]] && grep -q "^TEST .* PASS" "${log}" && ! grep -q "^TEST .* FAIL" "${log}"; then
    [[ -s ${COV}/dat/${name}.dat ]] && continue
    echo "coverage: ${name} passed but wrote no coverage data"
    missing=$((missing + 1))
  else
    rm -f "${COV}/dat/${name}.dat"
    echo "coverage: ${name} did not pass, so its coverage is left out"
    failed_runs=$((failed_runs + 1))
  fi
done <"${list}"

# MERGE
shopt -s nullglob
dat_files=("${COV}"/dat/*.dat)
if [[ ${#dat_files[@]} -eq 0 ]]; then
  echo "coverage: no coverage data"
  exit 1
fi
echo "coverage: data of ${#dat_files[@]} runs, ${failed_runs} failing runs left out"
verilator_coverage --write "${COV}/merged.dat" "${dat_files[@]}" >"${COV}/logs/merge.log" 2>&1 || {
  echo "coverage: merge failed, see ${COV}/logs/merge.log"
  exit 1
}

# REPORT
python3 dv/coverage/coverage_report.py "${COV}/merged.dat" dv/coverage/exclusions.txt "${COV}" "${missing}"
