#!/usr/bin/env bash
# Runs a list of tests and prints one line per test and the summary line.
# Usage: run_tests.sh LIST_FILE KNOWN_FILE -- each LIST line: name command...
set -u
list=$1
known=$2
pass=0
fail=0
known_fail=0
failed=()
while read -r name cmd; do
  [[ -z "${name}" || "${name}" == \#* ]] && continue
  log="build/logs/${name}.log"
  mkdir -p build/logs
  timeout 1200 bash -c "${cmd}" </dev/null >"${log}" 2>&1
  rc=$?
  if [[ ${rc} -eq 0 ]] && grep -q "^TEST .* PASS" "${log}" && ! grep -q "^TEST .* FAIL" "${log}"; then
    echo "PASS ${name}"
    pass=$((pass + 1))
  elif grep -qx "${name}" "${known}" 2>/dev/null; then
    echo "KNOWN-FAIL ${name} (listed in the known issues): $(grep -m1 -E 'FAIL|Error|error' "${log}" | cut -c1-160)"
    known_fail=$((known_fail + 1))
  else
    echo "FAIL ${name} (rc ${rc}): $(grep -m1 -E 'FAIL|Error|error|fatal' "${log}" | cut -c1-200)"
    fail=$((fail + 1))
    failed+=("${name}")
  fi
done <"${list}"
echo "known failures: ${known_fail}"
echo "${pass} passed, ${fail} failed"
[[ ${fail} -eq 0 ]]
