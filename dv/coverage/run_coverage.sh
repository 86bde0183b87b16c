#!/usr/bin/env bash
# Line and branch coverage of the RTL over the top-level and unit tests.
set -u -o pipefail
cd "$(dirname "$0")/../.."

COV=build/cov
TARGET=90
EXCLUDE=dv/coverage/exclusions.txt
export TMPDIR=${TMPDIR:-/tmp}

rm -rf "${COV}/dat" "${COV}/logs" "${COV}/annotate"
mkdir -p "${COV}/dat" "${COV}/logs"
failed=0

# SETTINGS FROM THE MAKEFILE
sim_flags_text=$(make -s --no-print-directory --eval 'cov-sim-flags: ; @:$(info $(SIM_FLAGS))' cov-sim-flags) || {
  echo "coverage: cannot read SIM_FLAGS from the Makefile"
  exit 1
}
units_text=$(make -s --no-print-directory --eval 'cov-units: ; @:$(info $(UNITS))' cov-units) || {
  echo "coverage: cannot read UNITS from the Makefile"
  exit 1
}
eval "sim_flags=(${sim_flags_text})"
read -r -a units <<<"${units_text}"
cov_flags=(--coverage-line --coverage-expr)

# BUILDS
build_one() {
  local name=$1
  shift
  mkdir -p "${COV}/${name}"
  if verilator "${sim_flags[@]}" "${cov_flags[@]}" -Mdir "${COV}/${name}" -f rtl/sby_sim.f "$@" \
    >"${COV}/logs/build_${name}.log" 2>&1; then
    echo "built ${name}"
  else
    echo "build of ${name} failed, see ${COV}/logs/build_${name}.log"
    return 1
  fi
}

pids=()
build_one top -f dv/tb/sim.f --top-module tb_top &
pids+=($!)
for unit in "${units[@]}"; do
  build_one "${unit}" -f "dv/unit/${unit}/files.f" --top-module "tb_${unit}" &
  pids+=($!)
done
for pid in "${pids[@]}"; do
  wait "${pid}" || failed=1
done

# TEST LIST
list=${COV}/tests.list
: >"${list}"
for unit in "${units[@]}"; do
  for seed in 1 2 3; do
    echo "unit_${unit}_s${seed} ${COV}/${unit}/Vtb_${unit} +verilator+rand+reset+2 +verilator+seed+${seed} +SEED=${seed}" >>"${list}"
  done
done
while read -r name seed args; do
  [[ -z "${name}" || "${name}" == \#* ]] && continue
  echo "top_${name}_s${seed} ${COV}/top/Vtb_top +TEST=${name} +SEED=${seed} +verilator+rand+reset+2 +verilator+seed+${seed} ${args}" >>"${list}"
done <dv/tests/top_tests.txt

# TEST RUNS
run_one() {
  local name=$1
  shift
  timeout 1200 bash -c "$* +verilator+coverage+file+${COV}/dat/${name}.dat" </dev/null >"${COV}/logs/${name}.log" 2>&1
  echo $? >"${COV}/logs/${name}.rc"
}

names=()
jobs_max=$(nproc)
while read -r name cmd; do
  names+=("${name}")
  while [[ $(jobs -r | wc -l) -ge ${jobs_max} ]]; do wait -n; done
  run_one "${name}" "${cmd}" &
done <"${list}"
wait

test_fail=0
known_fail=0
for name in "${names[@]}"; do
  log=${COV}/logs/${name}.log
  rc=$(cat "${COV}/logs/${name}.rc" 2>/dev/null || echo 255)
  if [[ ${rc} -eq 0 ]] && grep -q "^TEST .* PASS" "${log}" && ! grep -q "^TEST .* FAIL" "${log}"; then
    [[ -s ${COV}/dat/${name}.dat ]] || {
      echo "FAIL ${name}: passed but wrote no coverage data"
      test_fail=$((test_fail + 1))
    }
  else
    # A failing test writes no coverage data. One in the known issues does not fail the run.
    rm -f "${COV}/dat/${name}.dat"
    reason=$(grep -m1 -E 'FAIL|Error|Fatal' "${log}" | cut -c1-160)
    if grep -qx -e "${name}" -e "${name%_s[0-9]*}" dv/tests/known_failures.txt 2>/dev/null; then
      echo "KNOWN-FAIL ${name} (rc ${rc}), no coverage data: ${reason}"
      known_fail=$((known_fail + 1))
    else
      echo "FAIL ${name} (rc ${rc}), no coverage data: ${reason}"
      test_fail=$((test_fail + 1))
    fi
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
verilator_coverage --annotate "${COV}/annotate" "${COV}/merged.dat" >"${COV}/logs/annotate.log" 2>&1 || {
  echo "coverage: annotation failed, see ${COV}/logs/annotate.log"
  failed=1
}

# REPORT
# Verilator numbers its points per build, so a point is named by file, line, kind, text and
# its rank among equal points of one instance, and the instances and builds are then OR-ed.
python3 - "${COV}/merged.dat" "${EXCLUDE}" "${COV}/report.txt" "${COV}/uncovered.txt" "${TARGET}" "${failed}" <<'PYTHON'
import collections
import os
import re
import sys

merged, exclude_path, report_path, uncovered_path, target, failed = sys.argv[1:]
target = float(target)
failed = int(failed)

# EXCLUSIONS
exclusions = []
with open(exclude_path) as handle:
    for number, text in enumerate(handle, 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        fields = text.split(None, 2)
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", fields[1]) if len(fields) > 1 else None
        if len(fields) < 3 or not match:
            print(f"coverage: {exclude_path}:{number}: expected 'file first-last reason'")
            failed = 1
            continue
        first = int(match.group(1))
        last = int(match.group(2) or first)
        if not os.path.isfile(fields[0]) or last < first or last > sum(1 for _ in open(fields[0])):
            print(f"coverage: {exclude_path}:{number}: no lines {first}-{last} in {fields[0]}")
            failed = 1
            continue
        exclusions.append([fields[0], first, last, fields[2], 0, 0])

# POINTS
record = re.compile(r"C '(.*)' (\d+)")
raw = collections.defaultdict(list)
with open(merged, encoding="latin-1") as handle:
    for text in handle:
        found = record.match(text)
        if not found:
            continue
        keys = dict(item.split("\x02", 1) for item in found.group(1).split("\x01") if item)
        name = keys.get("f", "")
        if not re.fullmatch(r"rtl/[^/]+\.sv", name):
            continue
        kind = keys.get("t", "")
        point = (name, int(keys.get("l", 0)), kind, keys.get("o", ""), keys.get("S", ""))
        raw[(keys.get("h", ""), point)].append((int(keys.get("n", 0)), int(found.group(2))))

hits = collections.defaultdict(int)
for (_, point), entries in raw.items():
    for rank, (_, count) in enumerate(sorted(entries)):
        hits[point + (rank,)] += count

# COUNTS
stats = collections.defaultdict(lambda: collections.Counter())
uncovered = collections.defaultdict(list)
for point, count in hits.items():
    name, line, kind = point[0], point[1], point[2]
    if kind not in ("line", "branch", "expr"):
        continue
    rule = next((e for e in exclusions if e[0] == name and e[1] <= line <= e[2]), None)
    if rule:
        rule[4] += 1
        rule[5] += count > 0
        continue
    stats[name][kind + "_total"] += 1
    stats[name][kind + "_hit"] += count > 0
    if count == 0 and kind != "expr":
        uncovered[name].append(point)

def percent(hit, total):
    return 100.0 * hit / total if total else 100.0

total = collections.Counter()
rows = []
for name in sorted(stats):
    counts = stats[name]
    total.update(counts)
    rows.append((name, counts))
rows.append(("overall", total))

with open(report_path, "w") as out:
    out.write("Line and branch (block) coverage of rtl/*.sv, Verilator --coverage-line, with\n")
    out.write("expression coverage (--coverage-expr) for information. 'line' counts every\n")
    out.write("statement block, case item and elsif arm; 'branch' counts each arm of if/else\n")
    out.write("and of ?:. Target: 90 % of line plus branch points.\n\n")
    header = f"{'file':34} {'line':>11} {'branch':>11} {'line+branch':>17} {'expression':>11}\n"
    out.write(header)
    for name, counts in rows:
        hit = counts["line_hit"] + counts["branch_hit"]
        points = counts["line_total"] + counts["branch_total"]
        out.write(f"{name:34} {counts['line_hit']:>5}/{counts['line_total']:<5} "
                  f"{counts['branch_hit']:>5}/{counts['branch_total']:<5} "
                  f"{hit:>5}/{points:<5} {percent(hit, points):5.1f} % "
                  f"{counts['expr_hit']:>5}/{counts['expr_total']:<5}\n")
    out.write("\nexclusions (points removed, of which hit):\n")
    for name, first, last, reason, removed, hit in exclusions:
        out.write(f"  {name}:{first}-{last} {removed} ({hit}) {reason}\n")
        if hit:
            print(f"coverage: warning, excluded lines {name}:{first}-{last} were reached")

sources = {}
with open(uncovered_path, "w") as out:
    for name in sorted(uncovered):
        if name not in sources:
            with open(name, errors="replace") as handle:
                sources[name] = handle.read().splitlines()
        out.write(f"# {name}: {len(uncovered[name])} uncovered\n")
        for _, line, kind, arm, _, _ in sorted(uncovered[name], key=lambda p: (p[1], p[2], p[3])):
            text = sources[name][line - 1].strip() if 0 < line <= len(sources[name]) else ""
            out.write(f"{name}:{line} [{kind} {arm}] {text}\n")

hit = total["line_hit"] + total["branch_hit"]
points = total["line_total"] + total["branch_total"]
if points == 0:
    print("coverage: no RTL points found")
    sys.exit(1)
figure = percent(hit, points)
print(f"line {total['line_hit']}/{total['line_total']}, branch {total['branch_hit']}/{total['branch_total']}, "
      f"expression {total['expr_hit']}/{total['expr_total']} (not targeted)")
print(f"coverage: {figure:.1f} % (target {target:.0f} %)")
print(f"report in {report_path}, uncovered points in {uncovered_path}")
sys.exit(1 if failed or figure < target else 0)
PYTHON
