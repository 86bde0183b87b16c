#!/usr/bin/env python3

import argparse
import re
import sys
from pathlib import Path

import pnr_report

ROOT = Path(__file__).resolve().parent.parent
SKIPPED_PORTS = {"i_clk", "i_rst_n"}
SKIPPED_NETS = {"i_clk", "i_rst_n", "gclk"}

# The layout list lays the event builder out at two column groups only, and the
# skid buffer at its default one-bit payload, so their clock trees are shallower
# than those of the instances in sby_top.
LAYOUT_DIRS = {"sby_event_builder": "event_builder_reduced"}
REDUCED_LAYOUTS = {"event_builder_reduced": "two-group layout", "skid_buffer": "one-bit layout"}
# The block feeds every unit clock port at one time, so a negative margin in
# that model fails. The balanced-flop model is reported beside it.
BLOCK_MODEL = "P"
GATE_UNIT = "sby_power_ctrl"
GATED_CLOCK_NET = "gclk"


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def base_name(expression):
    match = re.match(r"\s*([A-Za-z_]\w*)", expression)
    return match.group(1) if match else None


def read_top(path):
    """Returns the instances as (module, instance, port, net) rows and the glue assigns."""
    text = strip_comments(path.read_text())
    rows = []
    instance_re = re.compile(r"\b(sby_\w+)\s*(?:#\s*\((?:[^()]|\([^()]*\))*\))?\s*(u_\w+)\s*\(", re.S)
    for match in instance_re.finditer(text):
        module, instance = match.group(1), match.group(2)
        depth, position = 1, match.end()
        while depth:
            depth += {"(": 1, ")": -1}.get(text[position], 0)
            position += 1
        body = text[match.end():position - 1]
        for port, expression in re.findall(r"\.(\w+)\s*\(((?:[^()]|\([^()]*\))*)\)", body):
            net = base_name(expression)
            if net:
                rows.append((module, instance, port, net))
    glue = {}
    for target, expression in re.findall(r"\bassign\s+(\w+)(?:\[[^\]]*\])?\s*=\s*([^;]+);", text):
        logic = re.search(r"[|&^~!?+-]", expression) is not None
        for source in re.findall(r"[A-Za-z_]\w*", expression):
            glue.setdefault(target, []).append((source, logic))
    return rows, glue


def read_ports(build):
    """Returns {(module, port): (direction, class, need, budget)}."""
    ports = {}
    for path in sorted(build.glob("sby_*/ports.txt")):
        for line in path.read_text().splitlines():
            if not line or line.startswith("#"):
                continue
            fields = line.split()
            if len(fields) != 8:
                sys.exit(f"{path}: unparsed line: {line}")
            module, direction, port, klass, need, _through, _sources, budget = fields
            ports[(module, port)] = (direction, klass, need, budget)
    return ports


def read_sdc(path, names=("clk_period", "io_max_delay", "wire_margin", "glue_allowance")):
    values = {}
    for name in names:
        match = re.search(rf"^set {name} (-?[0-9.]+)", path.read_text(), re.M)
        if not match:
            sys.exit(f"{path}: no value for {name}")
        values[name] = float(match.group(1))
    return values


# CLOCK MODELS
# Each unit is signed off with its clock port at time zero, so its own
# insertion delay is inside its budgets. What a connection keeps for the wire
# is its budget margin plus the receiver's clock port time less the driver's.
# With the unit clock ports fed at one time that difference is zero. With the
# flops of every unit balanced to one time it is the driver's insertion delay
# less the receiver's, taken at its worst (least for the launching flops, most
# for the capturing ones). A clock request is captured by a gate in the power
# controller, which sits ahead of every gated unit's clock port, so it loses
# the gate's delay in both models, and with balanced flops also the deepest
# gated branch.
def read_layout(root, module, sdc_key, problems):
    """Returns (latency, note) for a signed-off unit, or (None, reason)."""
    unit = LAYOUT_DIRS.get(module, module.removeprefix("sby_"))
    work = root / unit
    status = pnr_report.read_text(work / "status.txt")
    if status != "done":
        return None, "no layout"
    unit_problems = []
    latency = pnr_report.read_latency(work / f"signoff-{sdc_key}.txt", unit_problems)
    problems.extend(f"{unit}: {problem}" for problem in unit_problems)
    if unit_problems:
        return None, "no figure"
    return latency, REDUCED_LAYOUTS.get(unit, "")


def port_range(latency, port, corner):
    """The sinks behind a port, or the whole unit's where none is."""
    low, high, sinks = latency["ports"].get(("port_latency", port, corner), (None, None, None))
    if sinks is None:
        return None
    if sinks:
        return low, high
    return pnr_report.unit_latency(latency, corner)


def clock_margins(args, connections, gated):
    sdc_key = pnr_report.sdc_hash(args.sdc)
    sdc = read_sdc(args.sdc, ("clk_period", "glue_allowance", "input_min_delay", "output_min_delay"))
    hold_gap = -sdc["output_min_delay"] - sdc["input_min_delay"]
    problems = []
    layouts = {}
    for module in sorted({key[0] for key in connections} | {key[2] for key in connections} | gated):
        layouts[module] = read_layout(args.layouts, module, sdc_key, problems)

    # GATE DELAY AND DEEPEST GATED BRANCH
    gate_latency, _ = layouts.get(GATE_UNIT, (None, None))
    gate_delay = {}
    deepest = {}
    unlaid = sorted(module for module in gated if layouts[module][0] is None or layouts[module][1])
    for corner in pnr_report.CORNERS:
        if gate_latency is None:
            continue
        extent = gate_latency["ports"].get(("clock_output", "o_gclk", corner))
        if extent is None or not extent[2]:
            problems.append(f"power_ctrl: no clock_output o_gclk {corner} in its sign-off")
            continue
        gate_delay[corner] = extent
        depths = [pnr_report.unit_latency(layouts[module][0], corner)[1] for module in gated
                  if layouts[module][0] is not None]
        deepest[corner] = extent[1] + max(depths, default=0.0)

    print()
    print(f"Margin left for the wire between units, in ns, against SDC {sdc_key}. P: unit clock ports")
    print("fed at one time. F: the flops of every unit balanced to one time. Hold adds the two")
    print(f"ports' hold slacks and the {hold_gap:+.1f} ns between the output and input minimum delays.")
    if gate_delay:
        for corner, (low, high, _sinks) in gate_delay.items():
            print(f"Clock gate delay, power_ctrl i_clk to o_gclk, {corner}: {low:.3f} to {high:.3f} ns; "
                  f"gate and deepest gated branch {deepest[corner]:.3f} ns")
    if unlaid:
        print(f"On a clock request F is an upper bound and hold F a lower one: {', '.join(unlaid)} "
              "not laid out at full size")
    titles = ("P slow", "P fast", "F slow", "F fast", "hold P", "hold F")
    print(f"{'driver':<40} {'receiver':<34} {'base':>5} " + " ".join(f"{title:>7}" for title in titles))
    worst = {title: None for title in titles}
    absent = 0
    for d_module, d_port, r_module, r_port, d_budget, r_budget, through_glue in connections:
        glue = sdc["glue_allowance"] if through_glue else 0.0
        base = sdc["clk_period"] - float(d_budget) - float(r_budget) - glue
        driver, d_note = layouts[d_module]
        receiver, r_note = layouts[r_module]
        name = f"{d_module.removeprefix('sby_')}.{d_port}"
        target = f"{r_module.removeprefix('sby_')}.{r_port}"
        if driver is None or receiver is None:
            reasons = sorted({note for note in (d_note, r_note) if note in ("no layout", "no figure")})
            print(f"{name:<40} {target:<34} {base:5.2f} {', '.join(reasons)}")
            absent += 1
            continue
        request = r_module == GATE_UNIT
        values = {}
        shift_hold = {"P": None, "F": None}
        for corner in pnr_report.CORNERS:
            launch = port_range(driver, d_port, corner)
            capture = port_range(receiver, r_port, corner)
            if launch is None or capture is None:
                problems.append(f"no port_latency for {name} or {target} at the {corner} corner")
                continue
            if request:
                if corner not in gate_delay:
                    continue
                values[f"P {corner}"] = base - gate_delay[corner][1]
                values[f"F {corner}"] = base + launch[0] - deepest[corner]
                early = {"P": -gate_delay[corner][0], "F": launch[1] - deepest[corner]}
            else:
                values[f"P {corner}"] = base
                values[f"F {corner}"] = base + launch[0] - capture[1]
                early = {"P": 0.0, "F": launch[1] - capture[0]}
            for model in early:
                if shift_hold[model] is None or early[model] > shift_hold[model]:
                    shift_hold[model] = early[model]

        # Hold: the receiver's clock port late against the driver's eats the
        # hold slack, so the skew enters with the opposite sign.
        hold_out = driver["slack"].get(d_port, (None, None))[1]
        hold_in = receiver["slack"].get(r_port, (None, None))[1]
        if hold_out is None or hold_in is None:
            problems.append(f"no hold slack for {name} or {target}")
        else:
            for model in ("P", "F"):
                if shift_hold[model] is not None:
                    values[f"hold {model}"] = hold_out + hold_in + hold_gap - shift_hold[model]
        cells = []
        for title in titles:
            value = values.get(title)
            if value is None:
                cells.append(f"{'-':>7}")
                continue
            bound = ""
            if request and unlaid and title.endswith("F"):
                bound = ">"
            elif request and unlaid and title.startswith("F"):
                bound = "<"
            cells.append(f"{bound + format(value, '.2f'):>7}")
            if worst[title] is None or value < worst[title][0]:
                worst[title] = (value, f"{name} to {target}")
            if value < 0 and BLOCK_MODEL in title.split():
                problems.append(f"{name} to {target} keeps {value:+.2f} ns in {title}")
        notes = ", ".join(note for note in (d_note, r_note) if note)
        print(f"{name:<40} {target:<34} {base:5.2f} " + " ".join(cells) + (f"  ({notes})" if notes else ""))
    for title in titles:
        if worst[title] is not None:
            print(f"worst {title}: {worst[title][0]:+.2f} ns, {worst[title][1]}")
    for problem in problems:
        print(f"clock margins: FAIL, {problem}")
    if absent:
        print(f"clock margins: FAIL, {absent} of {len(connections)} connections have a unit "
              "with no signed-off layout")
    return len(problems) + (1 if absent else 0)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=ROOT / "build" / "unit_timing", type=Path)
    parser.add_argument("--top", default=ROOT / "rtl" / "sby_top.sv", type=Path)
    parser.add_argument("--sdc", default=ROOT / "syn" / "constraint.sdc", type=Path)
    parser.add_argument("--layouts", type=Path,
                        help="root of the unit layouts; adds the margins left under each clock model")
    args = parser.parse_args()
    sdc = read_sdc(args.sdc)
    period, margin, glue_allowance = sdc["clk_period"], sdc["wire_margin"], sdc["glue_allowance"]

    rows, glue = read_top(args.top)
    ports = read_ports(args.build)
    modules = {module for module, _instance, _port, _net in rows}
    missing = sorted(module for module in modules if not any(key[0] == module for key in ports))

    # DRIVERS AND RECEIVERS PER NET
    # A net built by an assign in sby_top inherits the drivers of its sources,
    # and the OR gates of that assign count as logic on the driving side.
    drivers, receivers = {}, {}
    failures = 0
    for module, instance, port, net in rows:
        if port in SKIPPED_PORTS or net in SKIPPED_NETS or module in missing:
            continue
        entry = ports.get((module, port))
        if entry is None:
            print(f"{module}.{port}: FAIL, no port class in {args.build}/{module}/ports.txt")
            failures += 1
            continue
        side = drivers if entry[0] == "output" else receivers
        side.setdefault(net, []).append((module, instance, port, False))
    for target, sources in glue.items():
        for source, logic in sources:
            for module, instance, port, through_glue in drivers.get(source, []):
                drivers.setdefault(target, []).append((module, instance, port, through_glue or logic))

    # CONNECTIONS
    print(f"Connections combinational on both sides, budgets in ns at {period} ns "
          f"less a {margin} ns wire margin")
    print(f"{'driver':<48} {'receiver':<40} {'out':>5} {'in':>5} {'sum':>6}  verdict")
    seen = set()
    connections = []
    for net in sorted(receivers):
        for d_module, d_instance, d_port, through_glue in drivers.get(net, []):
            d_dir, d_class, d_need, d_budget = ports[(d_module, d_port)]
            for r_module, r_instance, r_port, _glue in receivers[net]:
                r_dir, r_class, r_need, r_budget = ports[(r_module, r_port)]
                driver_logic = d_class == "logic" or through_glue
                if not (driver_logic and r_class == "logic"):
                    continue
                key = (d_module, d_port, r_module, r_port)
                if key in seen:
                    continue
                seen.add(key)
                connections.append((d_module, d_port, r_module, r_port, d_budget, r_budget, through_glue))
                try:
                    total = float(d_budget) + float(r_budget)
                except ValueError:
                    total = None
                limit = period - margin - (glue_allowance if through_glue else 0.0)
                if total is None:
                    verdict = "FAIL, no budget"
                    failures += 1
                elif total > limit + 1e-9:
                    verdict = f"FAIL, over {limit:.2f} ns"
                    failures += 1
                else:
                    verdict = "ok"
                glue_mark = " (OR in sby_top)" if through_glue else ""
                sum_text = f"{total:6.2f}" if total is not None else "     -"
                print(f"{d_module + '.' + d_port + glue_mark:<48} {r_module + '.' + r_port:<40} "
                      f"{d_budget:>5} {r_budget:>5} {sum_text}  {verdict}")
    # BUDGETS WITH NO SUCH CONNECTION
    used = {(key[0], key[1]) for key in seen} | {(key[2], key[3]) for key in seen}
    plain = f"{period - sdc['io_max_delay']:.2f}"
    for (module, port), (_direction, _class, _need, budget) in sorted(ports.items()):
        if budget != plain and (module, port) not in used:
            print(f"note: {module}.{port} has a {budget} ns budget but no connection "
                  f"through logic on both sides")
    for module in missing:
        print(f"{module}: FAIL, no port classes in {args.build}/{module}/ports.txt")
        failures += 1
    if args.layouts:
        gated = {module for module, _instance, port, net in rows
                 if port == "i_clk" and net == GATED_CLOCK_NET}
        failures += clock_margins(args, connections, gated)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
