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

# MODEL_WAIT names the folder of models that are still being built. Each build
# leaves <model>.finished, passed or failed, and the whole build leaves
# builds.finished there, so that no test waits for a build that never ran.
model_wait=${MODEL_WAIT:-}

model_ready() {
  local model=${1%% *}
  [[ -z ${model_wait} || ${model} != "${model_wait}"* || -e ${model}.finished ||
    -e ${model_wait}builds.finished ]]
}

names=()
commands=()
while read -r name cmd; do
  [[ -z "${name}" || "${name}" == \#* ]] && continue
  names+=("${name}")
  commands+=("${cmd}")
  rm -f "build/logs/${name}.rc"
done <"${list}"

# LAUNCH
# Tests start in list order, and a test whose model is not built yet is passed
# over until it is.
waiting=("${!names[@]}")
while [[ ${#waiting[@]} -gt 0 ]]; do
  later=()
  for i in "${waiting[@]}"; do
    if [[ $(jobs -r | wc -l) -lt ${jobs} ]] && model_ready "${commands[i]}"; then
      run_one "${names[i]}" "${commands[i]}" &
    else
      later+=("${i}")
    fi
  done
  waiting=("${later[@]}")
  if [[ ${#waiting[@]} -eq 0 ]]; then
    break
  elif [[ $(jobs -r | wc -l) -ge ${jobs} ]]; then
    wait -n
  else
    sleep 2
  fi
done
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
