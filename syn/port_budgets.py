#!/usr/bin/env python3
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
BUILD = ROOT / "build" / "unit_timing"
SKIPPED = {"i_clk", "i_rst_n", "gclk"}


def read_top(path):
    """Instance ports of sby_top as (module, port, net) rows, the nets its assigns build, and its own ports."""
    text = re.sub(r"/\*.*?\*/|//[^\n]*", "", path.read_text(), flags=re.S)
    header = text[:text.index(");")]
    own_ports = set(re.findall(r"\b(?:input|output|inout)\b[^,]*?(\w+)\s*(?=,|$)", header))
    if not own_ports:
        sys.exit(f"port_budgets: FAIL, no ports found in the header of {path}")
    rows = []
    instance = re.compile(r"\b(sby_\w+)\s*(?:#\s*\((?:[^()]|\([^()]*\))*\))?\s*u_\w+\s*\(", re.S)
    for match in instance.finditer(text):
        depth, position = 1, match.end()
        while depth:
            depth += {"(": 1, ")": -1}.get(text[position], 0)
            position += 1
        body = text[match.end():position - 1]
        for port, expression in re.findall(r"\.(\w+)\s*\(((?:[^()]|\([^()]*\))*)\)", body):
            net = re.match(r"\s*([A-Za-z_]\w*)", expression)
            if net:
                rows.append((match.group(1), port, net.group(1)))
    glue = {}
    for target, expression in re.findall(r"\bassign\s+(\w+)(?:\[[^\]]*\])?\s*=\s*([^;]+);", text):
        logic = re.search(r"[|&^~!?+-]", expression) is not None
        glue.setdefault(target, []).extend((source, logic) for source in re.findall(r"[A-Za-z_]\w*", expression))
    return rows, glue, own_ports


def sdc_value(text, name):
    match = re.search(rf"^set {name} (-?[0-9.]+)", text, re.M)
    if not match:
        sys.exit(f"port_budgets: FAIL, no {name} in syn/constraint.sdc")
    return float(match.group(1))


def main():
    sdc = (ROOT / "syn" / "constraint.sdc").read_text()
    period, margin = sdc_value(sdc, "clk_period"), sdc_value(sdc, "wire_margin")
    glue_allowance, plain = sdc_value(sdc, "glue_allowance"), period - sdc_value(sdc, "io_max_delay")
    hold_default, min_default = sdc_value(sdc, "output_min_hold"), sdc_value(sdc, "input_min_delay")
    skew = sdc_value(sdc, "skew_allowance")
    rows, glue, own_ports = read_top(ROOT / "rtl" / "sby_top.sv")

    # PORT CLASSES
    ports = {}
    for path in sorted(BUILD.glob("sby_*/ports.txt")):
        for line in path.read_text().splitlines():
            fields = line.split()
            try:
                if len(fields) != 6 or fields[1] not in ("input", "output") or fields[3] not in ("logic", "plain"):
                    raise ValueError
                ports[(fields[0], fields[2])] = (fields[1], fields[3] == "logic", float(fields[4]), float(fields[5]))
            except ValueError:
                sys.exit(f"port_budgets: FAIL, unparsed line in {path}: {line}")
    failures = 0
    for module in sorted({row[0] for row in rows} - {key[0] for key in ports}):
        print(f"{module}: FAIL, no port classes in {BUILD}/{module}/ports.txt")
        failures += 1

    # DRIVERS AND RECEIVERS PER NET
    # A net built by an assign in sby_top takes the drivers of its sources, and
    # the OR gates of that assign count as logic on the driving side. The ports
    # of sby_top itself lie outside the block and make no connection here.
    drivers, receivers = {}, {}
    for module, port, net in rows:
        if port in SKIPPED or net in SKIPPED | own_ports or not any(key[0] == module for key in ports):
            continue
        if (module, port) not in ports:
            print(f"{module}.{port}: FAIL, no port class")
            failures += 1
            continue
        side = drivers if ports[(module, port)][0] == "output" else receivers
        side.setdefault(net, []).append((module, port, False))
    for target, sources in glue.items():
        for source, logic in sources:
            drivers.setdefault(target, []).extend((m, p, g or logic) for m, p, g in drivers.get(source, []))

    # CONNECTIONS THROUGH LOGIC ON BOTH SIDES
    print(f"Connections through logic on both sides, budgets in ns at {period} ns less a {margin} ns wire margin")
    print(f"{'driver':<48} {'receiver':<40} {'out':>5} {'in':>5} {'sum':>6}  verdict")
    seen = set()
    for net in sorted(receivers):
        for d_module, d_port, through_glue in drivers.get(net, []):
            _, d_logic, d_budget, _ = ports[(d_module, d_port)]
            for r_module, r_port, _ in receivers[net]:
                _, r_logic, r_budget, _ = ports[(r_module, r_port)]
                key = (d_module, d_port, r_module, r_port)
                if not ((d_logic or through_glue) and r_logic) or key in seen:
                    continue
                seen.add(key)
                limit = period - margin - (glue_allowance if through_glue else 0.0)
                verdict = "ok" if d_budget + r_budget <= limit + 1e-9 else f"FAIL, over {limit:.2f} ns"
                failures += verdict != "ok"
                driver = f"{d_module}.{d_port}" + (" (OR in sby_top)" if through_glue else "")
                print(f"{driver:<48} {r_module + '.' + r_port:<40} "
                      f"{d_budget:5.2f} {r_budget:5.2f} {d_budget + r_budget:6.2f}  {verdict}")
    print(f"{len(seen)} connections")

    # BUDGETS WITH NO SUCH CONNECTION
    used = {key[:2] for key in seen} | {key[2:] for key in seen}
    for (module, port), (_, _, budget, _) in sorted(ports.items()):
        if abs(budget - plain) > 1e-9 and (module, port) not in used:
            print(f"note: {module}.{port} has a {budget:.2f} ns budget but no connection through logic on both sides")

    # MINIMUM DELAYS ON EVERY CONNECTION
    # An OR in sby_top only delays a change, so its sources count as wired.
    print()
    print("Minimum delays on every connection between units, in ns: the driver's hold must be at least")
    print(f"the receiver's input minimum plus {skew} ns of skew between the two clock ports")
    print(f"{'driver':<48} {'receiver':<40} {'hold':>5} {'min':>5}  verdict")
    pairs, at_default = set(), 0
    for net in sorted(receivers):
        for d_module, d_port, through_glue in drivers.get(net, []):
            hold = ports[(d_module, d_port)][3]
            for r_module, r_port, _ in receivers[net]:
                key = (d_module, d_port, r_module, r_port)
                if key in pairs:
                    continue
                pairs.add(key)
                minimum = ports[(r_module, r_port)][3]
                verdict = "ok" if hold >= minimum + skew - 1e-9 else f"FAIL, below {minimum + skew:.2f} ns"
                failures += verdict != "ok"
                if verdict == "ok" and abs(hold - hold_default) < 1e-9 and abs(minimum - min_default) < 1e-9:
                    at_default += 1
                    continue
                driver = f"{d_module}.{d_port}" + (" (OR in sby_top)" if through_glue else "")
                print(f"{driver:<48} {r_module + '.' + r_port:<40} {hold:5.2f} {minimum:5.2f}  {verdict}")
    print(f"{at_default} further connections at the default pair, {hold_default} ns hold and "
          f"{min_default} ns input minimum, ok")
    print(f"{len(pairs)} connections")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
