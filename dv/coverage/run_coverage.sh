#!/usr/bin/env bash
# Line, branch and cover-point coverage over the unit and top-level tests.
set -u -o pipefail
cd "$(dirname "$0")/../.."

COV=build/cov
export TMPDIR=${TMPDIR:-/tmp}
jobs_max=${COV_JOBS:-$(nproc)}
rm -rf "${COV}"
mkdir -p "${COV}/dat" "${COV}/logs"
failed=0

# BUILDS
# The Makefile's simulation flags, with two compile threads per build and two builds at a time.
make_value() { make -s --no-print-directory --eval "value: ; @:\$(info \$($1))" value; }
sim_flags_text=$(make_value SIM_FLAGS) && units_text=$(make_value UNITS) || {
  echo "coverage: cannot read SIM_FLAGS and UNITS from the Makefile"
  exit 1
}
eval "sim_flags=(${sim_flags_text/-j 0/-j 2})"
read -r -a units <<<"${units_text}"

build_one() {
  local dir=$1 top=$2 files=$3
  mkdir -p "${COV}/${dir}"
  if verilator "${sim_flags[@]}" --coverage-line --coverage-expr --coverage-user -Mdir "${COV}/${dir}" \
    -f rtl/sby_sim.f -f "${files}" --top-module "${top}" >"${COV}/logs/build_${top}.log" 2>&1; then
    echo "built ${top}"
  else
    echo "build of ${top} failed, see ${COV}/logs/build_${top}.log"
    return 1
  fi
}

builds=("top tb_top dv/tb/sim.f")
for unit in "${units[@]}"; do builds+=("unit/${unit} tb_${unit} dv/unit/${unit}/files.f"); done
# A build that fails shows up again as the failure of each of its tests.
for spec in "${builds[@]}"; do
  while [[ $(jobs -r | wc -l) -ge 2 ]]; do wait -n; done
  # shellcheck disable=SC2086
  build_one ${spec} &
done
wait

# TEST RUNS
# The list of make test, without the C model's self-test. The instrumented runs are slower than
# those of make test, so each gets an hour before it counts as failed.
make -s --no-print-directory BUILD="${COV}" test-list || exit 1
names=()
while read -r name cmd; do
  [[ ${name} == model ]] && continue
  names+=("${name}")
  while [[ $(jobs -r | wc -l) -ge ${jobs_max} ]]; do wait -n; done
  (
    timeout 3600 bash -c "${cmd} +verilator+coverage+file+${COV}/dat/${name}.dat" </dev/null >"${COV}/logs/${name}.log" 2>&1
    echo $? >"${COV}/logs/${name}.rc"
  ) &
done <"${COV}/tests.list"
wait

# A failing test writes no coverage data. One in the known issues does not fail the run.
test_fail=0
known_fail=0
for name in "${names[@]}"; do
  log=${COV}/logs/${name}.log
  rc=$(cat "${COV}/logs/${name}.rc" 2>/dev/null || echo 255)
  if [[ ${rc} -eq 0 ]] && grep -q "^TEST .* PASS" "${log}" && ! grep -q "^TEST .* FAIL" "${log}"; then
    [[ -s ${COV}/dat/${name}.dat ]] && continue
    echo "FAIL ${name}: passed but wrote no coverage data"
    test_fail=$((test_fail + 1))
    continue
  fi
  rm -f "${COV}/dat/${name}.dat"
  reason=$(grep -m1 -E 'FAIL|Error|Fatal' "${log}" | cut -c1-160)
  if grep -qx -e "${name}" -e "${name%_s[0-9]*}" dv/tests/known_failures.txt 2>/dev/null; then
    echo "KNOWN-FAIL ${name} (rc ${rc}), no coverage data: ${reason}"
    known_fail=$((known_fail + 1))
  else
    echo "FAIL ${name} (rc ${rc}), no coverage data: ${reason}"
    test_fail=$((test_fail + 1))
  fi
done
echo "tests: $((${#names[@]} - test_fail - known_fail)) of ${#names[@]} passed, ${known_fail} known failures"
[[ ${test_fail} -eq 0 ]] || failed=1

# MERGE
shopt -s nullglob
dat_files=("${COV}"/dat/*.dat)
if [[ ${#dat_files[@]} -eq 0 ]]; then
  echo "coverage: no coverage data"
  exit 1
fi
verilator_coverage --write "${COV}/merged.dat" "${dat_files[@]}" >"${COV}/logs/merge.log" 2>&1 || {
  echo "coverage: merge failed, see ${COV}/logs/merge.log"
  exit 1
}

# REPORT
python3 dv/coverage/coverage_report.py "${COV}/merged.dat" dv/coverage/exclusions.txt "${COV}" "${failed}"
