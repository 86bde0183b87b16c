#!/usr/bin/env bash
# Runs a list of tests in parallel and prints one line per test and the summary line.
# Usage: run_tests.sh LIST_FILE KNOWN_FILE; each LIST line is: name command...
set -u
list=$1
known=$2
jobs=${TEST_JOBS:-$(nproc)}
# Coverage-instrumented runs take up to four times as long as plain ones.
limit=${TEST_LIMIT:-3600}
mkdir -p build/logs

run_one() {
  local name=$1
  shift
  timeout "${limit}" bash -c "$*" </dev/null >"build/logs/${name}.log" 2>&1
  echo $? >"build/logs/${name}.rc"
}

names=()
while read -r name cmd; do
  [[ -z "${name}" || "${name}" == \#* ]] && continue
  names+=("${name}")
  rm -f "build/logs/${name}.rc"
  while [[ $(jobs -r | wc -l) -ge ${jobs} ]]; do wait -n; done
  run_one "${name}" "${cmd}" &
done <"${list}"
wait

pass=0
fail=0
known_fail=0
for name in "${names[@]}"; do
  log="build/logs/${name}.log"
  rc=$(cat "build/logs/${name}.rc" 2>/dev/null || echo 255)
  base=${name%_s[0-9]*}
  if [[ ${rc} -eq 0 ]] && grep -q "^TEST .* PASS" "${log}" && ! grep -q "^TEST .* FAIL" "${log}"; then
    echo "PASS ${name}"
    pass=$((pass + 1))
  elif grep -qx -e "${name}" -e "${base}" "${known}" 2>/dev/null; then
    echo "KNOWN-FAIL ${name} (in the known issues): $(grep -m1 -E 'FAIL|Error|fatal' "${log}" | cut -c1-160)"
    known_fail=$((known_fail + 1))
  elif [[ ${rc} -eq 124 ]]; then
    echo "FAIL ${name}: time-out after ${limit} s"
    fail=$((fail + 1))
  else
    echo "FAIL ${name} (rc ${rc}): $(grep -m1 -E 'FAIL|Error|fatal' "${log}" | cut -c1-200)"
    fail=$((fail + 1))
  fi
done
echo "known failures: ${known_fail}"
echo "${pass} passed, ${fail} failed"
[[ ${fail} -eq 0 ]]
