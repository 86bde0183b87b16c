#!/usr/bin/env python3
"""Draws mutant lines once with shuf and picks each fault from a fixed operator list.

Appends rows to dv/mutants/mutants.tsv; rows already there are kept.
Usage: draw.py COUNT SEED FILE[@REV]:TEST [FILE[@REV]:TEST ...]
With @REV only the lines changed or added since git revision REV are drawn.
"""
import os
import re
import subprocess
import sys

TABLE = "dv/mutants/mutants.tsv"

# Fixed operator list, tried in this order on a drawn line.
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    ("<=", "<"),
    (">=", ">"),
    (" < ", " <= "),
    (" > ", " >= "),
    ("+ 1", "+ 2"),
    ("- 1", "- 2"),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("'1", "'0"),
    ("'0", "'1"),
    (" & ", " | "),
    (" | ", " & "),
    ("!", ""),
    ("~", ""),
]

CONTROL = re.compile(r"\b(if|case)\b|\?|(valid|ready|ptr|cnt|count|state|sel|full|empty|done|last|end|pop|push|req|take|ok|clear|abort)\w*\s*(<=|=)", re.I)


def candidate(line):
    code = line.split("//")[0]
    stripped = code.strip()
    if re.search(r"\bassert\b|\bproperty\b|\|->|\|=>|disable iff|\bfor\s*\(", code):
        return None
    if not stripped or stripped.startswith(("module", "import", "localparam", "parameter", "input", "output", "logic", "typedef", "`", "assert", "cover", "assume")):
        return None
    if re.match(r"^(end|begin|else|default|endcase|endmodule|always|generate|endgenerate|property|endproperty)\b", stripped):
        return None
    for old, new in OPERATORS:
        if old == "<=" and "<=" in code and re.search(r"\w+\s*<=", code) and "if" not in code:
            continue  # a nonblocking assignment, not a comparison
        # "+ 1" in "+ 1'b1" would give "+ 2'b1", the same value
        if old in ("+ 1", "- 1") and not re.search(re.escape(old) + r"(?!['\w])", code):
            continue
        if old in code:
            return old, new
    return None


def main():
    count = int(sys.argv[1])
    seed = sys.argv[2]
    pairs = [a.split(":") for a in sys.argv[3:]]
    pool = []
    for spec, test in pairs:
        path, _, rev = spec.partition("@")
        changed = None
        if rev:
            diff = subprocess.run(["git", "diff", "-U0", rev, "--", path],
                                  capture_output=True, text=True, check=True).stdout
            changed = set()
            for start, length in re.findall(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
                changed.update(range(int(start), int(start) + int(length or 1)))
        with open(path) as f:
            in_checks = False
            for number, line in enumerate(f, 1):
                # assertion sections are checks, not design
                if line.strip().startswith("`ifndef SYNTHESIS"):
                    in_checks = True
                if in_checks:
                    if line.strip().startswith("`endif"):
                        in_checks = False
                    continue
                found = candidate(line)
                if found and (changed is None or number in changed):
                    kind = "control" if CONTROL.search(line) else "data"
                    pool.append(f"{path}\t{number}\t{test}\t{kind}")
    rows = []
    if os.path.exists(TABLE):
        with open(TABLE) as f:
            rows = [r for r in f.read().splitlines() if r and not r.startswith("#")]
    taken = {tuple(r.split("\t")[1:3]) for r in rows}
    source = subprocess.run(["openssl", "enc", "-aes-256-ctr", "-pass", f"pass:{seed}", "-nosalt"],
                            input=b"\0" * 65536, capture_output=True).stdout
    srcfile = "build/mutants/random_source"
    os.makedirs("build/mutants", exist_ok=True)
    with open(srcfile, "wb") as f:
        f.write(source)
    shuffled = subprocess.run(["shuf", f"--random-source={srcfile}"], input="\n".join(pool),
                              capture_output=True, text=True).stdout.splitlines()
    control = [p for p in shuffled if p.endswith("control")]
    data = [p for p in shuffled if p.endswith("data")]
    picked = []
    for group in (control, data):
        n = 0
        for entry in group:
            path, number, test, kind = entry.split("\t")
            if (path, number) in taken or n >= count // 2:
                continue
            picked.append(entry)
            n += 1
    next_id = max((int(r.split("\t")[0][1:]) for r in rows), default=0) + 1
    with open(TABLE, "a") as out:
        if not rows:
            out.write("# Deliberate test bugs: each row is one planted fault, applied to a copy of the RTL only.\n")
            out.write("# id\tfile\tline\ttest\tkind\told\tnew\n")
        for entry in picked:
            path, number, test, kind = entry.split("\t")
            with open(path) as f:
                line = f.read().splitlines()[int(number) - 1]
            old, new = candidate(line)
            code = line.split("//")[0]
            mutated = code.replace(old, new, 1) + line[len(code):]
            out.write(f"M{next_id:02d}\t{path}\t{number}\t{test}\t{kind}\t{line.strip()}\t{mutated.strip()}\n")
            next_id += 1


if __name__ == "__main__":
    main()
