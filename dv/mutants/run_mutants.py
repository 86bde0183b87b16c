#!/usr/bin/env python3
# Applies each planted fault of mutants.tsv to a copy of the RTL and runs its test.
# A mutant is killed when its test fails. A build error or a time-out is no kill.
# Every row must be killed or proved equivalent, and at most two may be waived,
# each with a reason.
import concurrent.futures
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = "dv/mutants/mutants.tsv"
PROVED = "dv/mutants/equivalent.txt"
WAIVED = "dv/mutants/waived.txt"
ACTIVE = "dv/mutants/active_units.txt"
OUT = os.path.join(ROOT, "build", "mutants")
JOBS = int(os.environ.get("MUTANT_JOBS", len(os.sched_getaffinity(0))))
RUN_LIMIT = 600
PROOF_LIMIT = 900
MAX_WAIVED = 2
SEEDS = (1, 2)

# The Makefile's simulation flags, with two compile threads per build
SIM_FLAGS = re.sub(r"-j \d+", "-j 2", os.environ.get("SIM_FLAGS", ""))

# The select is a DPI function, so Verilator cannot fold it away. It reads
# SBY_MUTANT once and returns that number on every later call.
SELECT_PKG = """package sby_mutant_pkg;
  import "DPI-C" pure function int sby_mutant_id();
endpackage
"""
SELECT_C = """#include <stdlib.h>
#ifdef __cplusplus
extern "C"
#endif
int sby_mutant_id(void) {
  static int id = -1;
  if (id < 0) {
    const char *text = getenv("SBY_MUTANT");
    id = text ? atoi(text) : 0;
  }
  return id;
}
"""

PROCEDURAL = re.compile(r"[A-Za-z_]\w*(\s*(\[[^\]]*\]|\.\w+))*\s*(<=|=)\s.*;")
CONTINUOUS = re.compile(r"(assign\s+[^=]*?=)\s*(.*);")
CONDITION = re.compile(r"((?:end\s+else\s+)?if\s*)\((.*)\)(\s*begin)")
CONNECTION = re.compile(r"(\.\w+\s*)\((.*)\)(,?)")


def log(text):
    print(text, flush=True)


# TABLE
def read_rows():
    rows = []
    with open(os.path.join(ROOT, TABLE)) as handle:
        for text in handle:
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            fields = text.split("\t")
            if len(fields) != 7:
                sys.exit(f"mutants: unparsed row in {TABLE}: {text}")
            ident, path, line, test, kind, old, new = fields
            rows.append(dict(id=ident, file=path, line=int(line), test=test, kind=kind, old=old, new=new))
    return rows


def read_proved():
    proved = {}
    with open(os.path.join(ROOT, PROVED)) as handle:
        for text in handle:
            if not text.strip() or text.startswith("#"):
                continue
            fields = text.split(None, 2)
            if len(fields) < 3 or not fields[1].endswith((".eqy", ".ys")):
                sys.exit(f"mutants: {PROVED} needs 'id proof reason' on every line: {text.strip()}")
            proved[fields[0]] = fields[1]
    return proved


def read_waived():
    waived = {}
    with open(os.path.join(ROOT, WAIVED)) as handle:
        for text in handle:
            if not text.strip() or text.startswith("#"):
                continue
            fields = text.split(None, 1)
            if len(fields) < 2 or fields[1].split()[0].endswith((".eqy", ".ys")):
                sys.exit(f"mutants: {WAIVED} needs 'id reason' on every line, and a proof goes in {PROVED}: "
                         f"{text.strip()}")
            waived[fields[0]] = " ".join(fields[1].split())
    return waived


def read_active():
    with open(os.path.join(ROOT, ACTIVE)) as handle:
        return {t.strip() for t in handle if t.strip() and not t.startswith("#")}


def bench_of(test):
    if test.startswith("top_"):
        return "tb_top", "dv/tb/sim.f", [f"+TEST={test[4:]}"]
    unit = test[len("unit_"):]
    return f"tb_{unit}", f"dv/unit/{unit}/files.f", []


# COPIES
def copy_tree(work):
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(work, "rtl"))
    shutil.copytree(os.path.join(ROOT, "dv"), os.path.join(work, "dv"))


def mutate_line(text, new):
    return text[: len(text) - len(text.lstrip())] + new


def line_matches(lines, row):
    return 0 < row["line"] <= len(lines) and lines[row["line"] - 1].strip() == row["old"]


def schema_line(row, number):
    """The row's line with old and new behind a run-time select, or None for other forms."""
    old, new = row["old"], row["new"]
    select = f"(sby_mutant_pkg::sby_mutant_id() == {number})"
    for pattern in (CONTINUOUS, CONDITION, CONNECTION):
        found_old, found_new = pattern.fullmatch(old), pattern.fullmatch(new)
        if found_old and found_new:
            if found_old.group(1) != found_new.group(1):
                return None
            if pattern is CONTINUOUS:
                return f"{found_old.group(1)} {select} ? ({found_new.group(2)}) : ({found_old.group(2)});"
            if found_old.group(3) != found_new.group(3):
                return None
            return (f"{found_old.group(1)}({select} ? ({found_new.group(2)}) : ({found_old.group(2)}))"
                    f"{found_old.group(3)}")
    if PROCEDURAL.fullmatch(old) and PROCEDURAL.fullmatch(new) and not old.startswith(("assign", "if", "for")):
        return f"if {select} begin {new} end else begin {old} end"
    return None


def build(work, top, files, extra=()):
    command = ["verilator", *shlex.split(SIM_FLAGS), "-Mdir", "obj", *extra, "-f", "rtl/sby_sim.f", "-f", files,
               "--top-module", top]
    with open(os.path.join(work, "build.log"), "w") as out:
        return subprocess.run(command, cwd=work, stdout=out, stderr=subprocess.STDOUT).returncode == 0


def run_test(work, top, args, seed, name, select=None):
    """Returns pass, fail or timeout for one seed of one test."""
    env = dict(os.environ)
    if select is not None:
        env["SBY_MUTANT"] = str(select)
    command = [os.path.join(work, "obj", f"V{top}"), "+verilator+rand+reset+2", f"+verilator+seed+{seed}",
               f"+SEED={seed}", *args]
    path = os.path.join(work, f"{name}_s{seed}.log")
    with open(path, "w") as out:
        try:
            code = subprocess.run(command, cwd=work, env=env, stdout=out, stderr=subprocess.STDOUT,
                                  stdin=subprocess.DEVNULL, timeout=RUN_LIMIT).returncode
        except subprocess.TimeoutExpired:
            return "timeout"
    with open(path, errors="replace") as handle:
        failed = any(re.match(r"TEST .* FAIL", text) for text in handle)
    return "fail" if code != 0 or failed else "pass"


def verdict(row, outcomes):
    if "fail" in outcomes:
        return f"KILLED {row['id']} ({row['test']}, seed {SEEDS[outcomes.index('fail')]})"
    if "timeout" in outcomes:
        return f"TIMEOUT {row['id']} ({row['test']}): no seed failed and one ran past {RUN_LIMIT} s"
    return f"SURVIVED {row['id']} ({row['test']})"


def seeds_until_kill(run):
    outcomes = []
    for seed in SEEDS:
        outcomes.append(run(seed))
        if outcomes[-1] == "fail":
            break
    return outcomes


# ONE BUILD PER MUTANT
def single(row):
    work = os.path.join(OUT, row["id"])
    copy_tree(work)
    path = os.path.join(work, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    if not line_matches(lines, row):
        return f"GONE {row['id']}: {row['file']}:{row['line']} no longer reads as the row's old text"
    lines[row["line"] - 1] = mutate_line(lines[row["line"] - 1], row["new"])
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    top, files, args = bench_of(row["test"])
    if not build(work, top, files):
        return f"BUILD-ERROR {row['id']}"
    return verdict(row, seeds_until_kill(lambda seed: run_test(work, top, args, seed, row["test"])))


# ONE BUILD PER TESTBENCH
# Every mutant of a testbench whose line is one whole statement, condition or port
# connection goes into one copy behind a run-time select. The copy must pass each
# named test with no mutant selected before its kills count.
def schema_plan(top, rows):
    """Edits the copy and sorts the rows into placed, rest and gone, without building."""
    work = os.path.join(OUT, f"schema_{top}")
    copy_tree(work)
    files = bench_of(rows[0]["test"])[1]
    edits, placed, rest, gone = {}, [], [], []
    for number, row in enumerate(rows, 1):
        if row["file"] not in edits:
            with open(os.path.join(work, row["file"])) as handle:
                edits[row["file"]] = (handle.read().split("\n"), set())
        lines, used = edits[row["file"]]
        if not line_matches(lines, row):
            gone.append(f"GONE {row['id']}: {row['file']}:{row['line']} no longer reads as the row's old text")
            continue
        text = schema_line(row, number)
        if text is None or row["line"] in used:
            rest.append(row)
            continue
        used.add(row["line"])
        lines[row["line"] - 1] = mutate_line(lines[row["line"] - 1], text)
        placed.append((row, number))
    if placed:
        for path, (lines, _) in edits.items():
            with open(os.path.join(work, path), "w") as handle:
                handle.write("\n".join(lines))
        with open(os.path.join(work, "sby_mutant_pkg.sv"), "w") as handle:
            handle.write(SELECT_PKG)
        with open(os.path.join(work, "sby_mutant.c"), "w") as handle:
            handle.write(SELECT_C)
    return work, files, placed, rest, gone


def schema_build(work, top, files, placed):
    if not build(work, top, files, ("sby_mutant_pkg.sv", "sby_mutant.c")):
        note = f"schema build of {top} failed, see {work}/build.log, so its mutants build one by one"
        return [], [row for row, _ in placed], [], [note]
    return [(work, top, row, number) for row, number in placed], [], [], []


def baseline(work, top, test, seed):
    return run_test(work, top, bench_of(test)[2], seed, f"{test}_none", 0)


def schema_run(work, top, row, number):
    args = bench_of(row["test"])[2]
    return verdict(row, seeds_until_kill(
        lambda seed: run_test(work, top, args, seed, f"{row['test']}_{row['id']}", number)))


# EQUIVALENCE PROOFS
# The row's line is found by its old text, so a proof survives lines moving
# above it, and it fails once the text is gone.
def proof(row, config):
    path = os.path.join(ROOT, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    found = [n for n, text in enumerate(lines, 1) if text.strip() == row["old"]]
    if row["line"] in found:
        number = row["line"]
    elif len(found) == 1:
        number = found[0]
    else:
        reason = "old text not found" if not found else f"old text on {len(found)} lines"
        return f"UNPROVED {row['id']}: {reason} in {row['file']}"
    work = os.path.join(OUT, "eqy", row["id"])
    shutil.rmtree(work, ignore_errors=True)
    for side in ("gold", "gate"):
        shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(work, side))
    folder = os.path.dirname(os.path.join(ROOT, config))
    for name in os.listdir(folder):
        if name.startswith(row["id"] + "."):
            shutil.copy(os.path.join(folder, name), work)
    gate = os.path.join(work, "gate", os.path.basename(row["file"]))
    lines[number - 1] = mutate_line(lines[number - 1], row["new"])
    with open(gate, "w") as handle:
        handle.write("\n".join(lines))
    # An eqy proof leaves its verdict in its status file, a Yosys one fails on equiv_status -assert
    if config.endswith(".eqy"):
        command = ["eqy", "-j", "2", "-f", "-d", "work", os.path.join(ROOT, config)]
    else:
        command = ["yosys", "-q", "-l", "yosys.log", "-s", os.path.join(ROOT, config)]
    tool = command[0]

    # eqy runs its solvers through make, so a time-out must end the whole process group
    with open(os.path.join(work, "proof.log"), "w") as out:
        process = subprocess.Popen(command, cwd=work, stdout=out, stderr=subprocess.STDOUT, start_new_session=True)
        try:
            code = process.wait(timeout=PROOF_LIMIT)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return f"UNPROVED {row['id']}: {tool} ran past {PROOF_LIMIT} s"
    if tool == "eqy":
        verdicts = [name for name in ("PASS", "FAIL", "UNKNOWN", "ERROR", "TIMEOUT")
                    if os.path.exists(os.path.join(work, "work", name))]
        status = " ".join(verdicts) or "no verdict"
        proved = verdicts == ["PASS"]
    else:
        with open(os.path.join(work, "yosys.log"), errors="replace") as handle:
            proved = "Equivalence successfully proven!" in handle.read()
        status = "proved" if proved else "not proved"
    if code == 0 and proved:
        return f"EQUIVALENT {row['id']} ({row['file']}:{number}, proved by {config})"
    return f"UNPROVED {row['id']}: {tool} {status}, see {work}/proof.log"


def main():
    if not SIM_FLAGS:
        sys.exit("mutants: SIM_FLAGS is not set, run through make mutants")
    os.makedirs(OUT, exist_ok=True)
    rows = read_rows()
    if len(sys.argv) > 1:
        rows = [row for row in rows if row["id"] in sys.argv[1:]]
    proved = read_proved()
    waived = read_waived()
    active = read_active()
    results, notes, problems = [], [], []

    # The rule holds over the whole table, whichever rows this run takes
    if len(waived) > MAX_WAIVED:
        problems.append(f"{len(waived)} mutants waived, at most {MAX_WAIVED} may be")
    table = {row["id"] for row in read_rows()}
    for ident in sys.argv[1:]:
        if ident not in table:
            problems.append(f"{ident} was asked for and is not in {TABLE}")
    for path, listed in ((PROVED, proved), (WAIVED, waived)):
        for ident in listed:
            if ident not in table:
                problems.append(f"{path} names {ident}, which is not in {TABLE}")
    for ident in sorted(set(proved) & set(waived)):
        problems.append(f"{ident} is both proved in {PROVED} and waived in {WAIVED}")

    # A waived row is not run, but its line must still be there
    benches, proofs = {}, []
    for row in rows:
        if row["id"] in proved:
            proofs.append(row)
        elif row["id"] in waived:
            with open(os.path.join(ROOT, row["file"])) as handle:
                if line_matches(handle.read().split("\n"), row):
                    results.append(f"WAIVED {row['id']}: {waived[row['id']]}")
                else:
                    results.append(f"GONE {row['id']}: {row['file']}:{row['line']} no longer reads as the row's "
                                   "old text")
        elif row["test"] not in active:
            results.append(f"SKIP {row['id']}: {row['test']} is not an active mutant test, so the row is not run")
        else:
            benches.setdefault(bench_of(row["test"])[0], []).append(row)

    with concurrent.futures.ThreadPoolExecutor(JOBS) as pool:
        pending = set()

        # The top-level copies take longest to build, so they start first, and a
        # mutant that cannot go behind the select builds beside its schema copy.
        for top in sorted(benches, key=lambda name: name != "tb_top"):
            work, files, placed, rest, gone = schema_plan(top, benches[top])
            results += gone
            if placed:
                pending.add(pool.submit(schema_build, work, top, files, placed))
            pending |= {pool.submit(single, row) for row in rest}
        pending |= {pool.submit(proof, row, proved[row["id"]]) for row in proofs}

        # A schema build queues the runs of its tests with no mutant selected, and the
        # mutant runs of a test follow once that test has passed every seed there.
        waiting = {}
        while pending:
            done, pending = concurrent.futures.wait(pending, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                value = future.result()
                if isinstance(value, str):
                    results.append(value)
                    continue
                if isinstance(value, tuple) and value[0] == "baseline":
                    _, key, outcome = value
                    entry = waiting[key]
                    entry["outcomes"].append(outcome)
                    if len(entry["outcomes"]) < len(SEEDS):
                        continue
                    if entry["outcomes"] == ["pass"] * len(SEEDS):
                        pending |= {pool.submit(schema_run, *item) for item in entry["items"]}
                    else:
                        notes.append(f"{key[1]} does not pass on the schema copy of {key[0]} with no mutant "
                                     "selected, so its mutants build one by one")
                        pending |= {pool.submit(single, item[2]) for item in entry["items"]}
                    continue
                placed, rest, gone, schema_notes = value
                results += gone
                notes += schema_notes
                pending |= {pool.submit(single, row) for row in rest}
                for item in placed:
                    work, top, row, _ = item
                    key = (top, row["test"])
                    if key not in waiting:
                        waiting[key] = dict(items=[], outcomes=[])
                        for seed in SEEDS:
                            pending.add(pool.submit(
                                lambda *args: ("baseline", (args[1], args[2]), baseline(*args)),
                                work, top, row["test"], seed))
                    waiting[key]["items"].append(item)

    order = {row["id"]: n for n, row in enumerate(rows)}
    results.sort(key=lambda text: order.get(text.split()[1].rstrip(":"), len(order)))
    with open(os.path.join(OUT, "results.txt"), "w") as handle:
        handle.write("\n".join(results + notes + problems) + "\n")
    for text in results + notes + problems:
        log(text)

    count = {kind: sum(text.startswith(kind + " ") for text in results)
             for kind in ("KILLED", "EQUIVALENT", "WAIVED", "SURVIVED", "TIMEOUT", "BUILD-ERROR", "GONE", "UNPROVED",
                          "SKIP")}
    passed = count["KILLED"] + count["EQUIVALENT"]
    failed = sum(count.values()) - passed - count["WAIVED"] + len(problems)
    log(f"mutants: {count['KILLED']} killed, {count['EQUIVALENT']} proved equivalent, {count['WAIVED']} waived, "
        f"{count['SURVIVED']} survived, {count['TIMEOUT']} timed out, {count['BUILD-ERROR']} build errors, "
        f"{count['GONE']} lines gone, {count['UNPROVED']} proofs failed, {count['SKIP']} not run")
    log(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
