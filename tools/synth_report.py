#!/usr/bin/env python3
"""Summary of a gatesyn run of tools/synth.tcl: per unit cells, area, flip-flops, macros and
worst slack by the layout estimate, the 20 worst estimated paths of the design, and every endpoint
that fails at the clock of the constraints, counted by the instance that holds it.
usage: synth_report.py [--size=TEXT] LOG SUMMARY TOP UNIT..."""
import re
import sys

SECTIONS = ["== cut endpoints", "== results", "== cells by module", "== memories", "== estimate",
            "== worst paths", "== failing endpoints"]


def split_sections(text):
    parts = {}
    current = None
    for line in text.splitlines():
        if line in SECTIONS:
            current = line
            parts[current] = []
        elif current:
            parts[current].append(line)
    return parts


def unit_of(module, units):
    base = re.split(r"__|\$", module)[0]
    return base if base in units else None


def cell_usage(lines):
    """module -> {cells, area, flops, latches, macros: {name: count}, subs: {module: count}}"""
    modules = {}
    module = None
    in_subs = False
    for line in lines:
        match = re.match(r"=== (.+) ===", line)
        if match:
            module = "(design)" if match.group(1) == "design hierarchy" else match.group(1)
            modules[module] = {"cells": 0, "area": 0.0, "flops": 0, "latches": 0, "macros": {},
                               "macro_area": 0.0, "subs": {}}
            in_subs = False
            continue
        if module is None:
            continue
        entry = modules[module]
        if re.match(r"\s+\d+\s+-\s+submodules", line):
            in_subs = True
            continue
        match = re.match(r"\s+(\d+)\s+-\s+(\S+)$", line)
        if in_subs and match:
            entry["subs"][match.group(2)] = int(match.group(1))
            continue
        match = re.match(r"\s+(\d+)\s+([\d.]+)\s+(\S+)$", line)
        if match:
            count, area, cell = int(match.group(1)), float(match.group(2)), match.group(3)
            if cell == "cells":
                continue
            if cell.startswith("fake"):
                entry["macros"][cell] = entry["macros"].get(cell, 0) + count
                entry["macro_area"] += area
                continue
            entry["cells"] += count
            entry["area"] += area
            if re.match(r"(DFF|SDF)", cell):
                entry["flops"] += count
            elif re.match(r"D[HL]Lx", cell):
                entry["latches"] += count
    return modules


def estimate_paths(lines):
    """(module, slack, text) for every path of the estimate"""
    paths = []
    module = None
    for line in lines:
        match = re.match(r"Module (\S+): period", line)
        if match:
            module = match.group(1)
            continue
        match = re.match(r"Path from (\S+) to (\S+): .* slack (-?[\d.]+)", line)
        if match and module:
            paths.append((module, float(match.group(3)), f"{match.group(1)} -> {match.group(2)}"))
    return paths


def failing_endpoints(lines):
    """(endpoint, slack, start) of each line of report_checks -format end, worst first"""
    found = []
    for line in lines:
        if not line.strip():
            continue
        match = re.match(r"Endpoint (\S+), slack (-?[\d.]+), from (\S+)$", line.strip())
        if match:
            found.append((match.group(1), float(match.group(2)), match.group(3)))
        elif line.strip() != "no path is found" and not line.startswith(("slacks are", "Note:", "Warning:")):
            sys.exit(f"synth_report: unparsed line in the failing endpoints: {line}")
    return sorted(found, key=lambda entry: entry[1])


def instance_counts(modules, top, units):
    """places of each unit in the design, through the kept hierarchy"""
    counts = {}

    def walk(module, factor):
        for sub, count in modules.get(module, {}).get("subs", {}).items():
            if sub.startswith("fake"):
                continue
            counts[sub] = counts.get(sub, 0) + factor * count
            walk(sub, factor * count)

    walk(top, 1)
    return counts


def main():
    arguments = sys.argv[1:]
    size = "full size"
    if arguments and arguments[0].startswith("--size="):
        size = arguments.pop(0)[len("--size="):]
    log, summary, top, units = arguments[0], arguments[1], arguments[2], set(arguments[3:])
    text = open(log).read()
    parts = split_sections(text)
    # every report must be there, and all but the memory list must say something
    untimed = "no timed path" in text
    may_be_empty = ["== memories", "== failing endpoints"] + (["== estimate"] if untimed else [])
    missing = [name for name in SECTIONS
               if name not in parts or (name not in may_be_empty and not any(line.strip() for line in parts[name]))]
    if missing:
        sys.exit(f"synth_report: sections missing from {log}: {', '.join(missing)}")

    note = re.search(r"\[FLOW-040\] (.*)", text)
    if not note:
        sys.exit("synth_report: the run gave no result note (FLOW-040)")
    modules = cell_usage(parts["== cells by module"])
    if top not in modules:
        sys.exit(f"synth_report: no cell usage for the top {top}")
    paths = estimate_paths(parts["== estimate"])
    if not paths and not untimed:
        sys.exit("synth_report: the estimate holds no timed path")
    places = instance_counts(modules, top, units)
    cut_line = [line for line in parts["== cut endpoints"] if line.startswith("cut: ")]
    if len(cut_line) != 1:
        sys.exit("synth_report: the cut endpoints line is missing")
    cuts = cut_line[0].split()[2:]
    failing = failing_endpoints(parts["== failing endpoints"])

    out = []
    out.append(f"Synthesis of {top} at {size}, slow corner, clock 1875 ps")
    out.append("")
    out.append("Whole design: " + note.group(1))
    if "[FLOW-042]" in text:
        out.append("The clock was out of reach (FLOW-042): synthesis aimed at what it could reach, so other paths")
        out.append("may show late by as much as the worst. Cut the worst endpoint (SYNTH_CUT) to see the next ones.")
    if cuts:
        out.append(f"Endpoints cut in this run only: {' '.join(cuts)}")
    latest = re.search(r"\[FLOW-046\] the latest path runs from (\S+) to (\S+?)[,;]", text)
    if latest:
        out.append(f"Latest path of the whole: {latest.group(1)} -> {latest.group(2)}")
    whole = re.search(r"(missed by|met with) (\d+) ps", note.group(1))
    whole_slack = None
    if whole:
        whole_slack = float(whole.group(2)) * (-1 if whole.group(1) == "missed by" else 1)
    out.append("")
    header = (f"{'unit':<16} {'module':<28} {'places':>6} {'cells':>9} {'area um2':>10} "
              f"{'flops':>8} {'latches':>7} {'macros':>6} {'worst slack ps':>14}")
    out.append(header)
    totals = {"cells": 0, "area": 0.0, "flops": 0, "macros": 0, "macro_area": 0.0}
    macro_counts = {}
    for module in sorted(modules):
        unit = unit_of(module, units) or ("(top)" if module == top else None)
        if unit is None:
            continue
        entry = modules[module]
        count = 1 if module == top else places.get(module, 0)
        slacks = [slack for name, slack, _ in paths if name == module]
        # the timing of the whole, with paths across the kept borders, counts for the top
        if module == top and whole_slack is not None:
            slacks.append(whole_slack)
        worst = f"{min(slacks):.1f}" if slacks else "none"
        macros = sum(entry["macros"].values())
        out.append(f"{unit:<16} {module:<28} {count:>6} {entry['cells']:>9} {entry['area']:>10.1f} "
                   f"{entry['flops']:>8} {entry['latches']:>7} {macros:>6} {worst:>14}")
        totals["cells"] += count * entry["cells"]
        totals["area"] += count * entry["area"]
        totals["flops"] += count * entry["flops"]
        totals["macros"] += count * macros
        totals["macro_area"] += count * entry["macro_area"]
        for name, number in entry["macros"].items():
            key = (unit, name)
            macro_counts[key] = macro_counts.get(key, 0) + number
    # a design without kept modules has no hierarchy total, and its top holds every cell
    design = modules.get("(design)", modules[top])
    macros = sum(design["macros"].values())
    out.append(f"{'design':<16} {'':<28} {'':>6} {design['cells']:>9} {design['area']:>10.1f} "
               f"{design['flops']:>8} {design['latches']:>7} {macros:>6}")
    if design["flops"] != totals["flops"]:
        sys.exit(f"synth_report: flip-flops by unit add up to {totals['flops']}, not {design['flops']}")
    out.append(f"macro area um2: {design['macro_area']:.1f}")
    out.append("")
    out.append("Macros per place of each unit")
    for (unit, name), number in sorted(macro_counts.items()):
        out.append(f"  {unit:<16} {name:<22} {number:>5}")
    out.append("")
    out.append("20 worst paths by the layout estimate (module, slack ps, start -> end)")
    for module, slack, text_path in sorted(paths, key=lambda path: path[1])[:20]:
        out.append(f"  {module:<28} {slack:>9.1f}  {text_path}")
    out.append("")
    out.append("Paths of the estimate with negative slack, by module. The estimate gives up to four paths of")
    out.append("each kind (port or register to port or register), so a module with four late paths of a kind")
    out.append("may have more.")
    late = {}
    for module, slack, _ in paths:
        if slack < 0:
            count, worst = late.get(module, (0, 0.0))
            late[module] = (count + 1, min(worst, slack))
    if not late:
        out.append("  none")
    for module, (count, worst) in sorted(late.items(), key=lambda item: item[1][1]):
        out.append(f"  {module:<28} {count:>4} paths, worst {worst:.1f} ps")
    out.append("")
    out.append(f"Failing endpoints by ideal clocks at the clock of the constraints: {len(failing)}")
    out.append("This timing has no clock tree, estimates wires by fan-out alone and repairs no net, so an")
    out.append("unbuffered net of wide fan-out shows far later here than in the estimate above, which counts")
    out.append("the buffers that layout will add. The list names every endpoint that may fail; the estimate")
    out.append("decides which do.")
    by_place = {}
    for name, slack, start in failing:
        place = name.split(".")[0] if "." in name else "(top)"
        worst, count = by_place.get(place, (0.0, 0))
        by_place[place] = (min(worst, slack), count + 1)
    for place, (worst, count) in sorted(by_place.items(), key=lambda item: item[1][0]):
        out.append(f"  {place:<40} {count:>6} endpoints, worst {worst:.1f} ps")
    out.append("The 20 worst of them (slack ps, endpoint, start)")
    for name, slack, start in failing[:20]:
        out.append(f"  {slack:>9.1f}  {name}  from {start}")
    out.append("")
    out.append("Arrays built as flip-flops outside the RAM wrappers")
    out.extend("  " + line for line in parts["== memories"] if line.strip())

    with open(summary, "w") as handle:
        handle.write("\n".join(out) + "\n")
    print("\n".join(out))


if __name__ == "__main__":
    main()
