#!/usr/bin/env python3

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


class Missing(Exception):
    pass


def read_json(path):
    if not path.is_file():
        raise Missing(f"{path}: missing")
    return json.loads(path.read_text())


def metric(metrics, path, key):
    if key not in metrics:
        raise Missing(f"{path}: no {key}")
    return metrics[key]


def read_checks(path):
    if not path.is_file():
        raise Missing(f"{path}: missing")
    slack = {}
    counts = {}
    latency = {}
    section = None
    corner = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.strip()
        match = re.fullmatch(r"corner (\w+) (max|min)", text)
        if match:
            section = (match.group(1), match.group(2))
            corner = None
            continue
        # one line per path group: the clock, the paths from an input
        # straight to an output, and the clock gate checks
        # of a block that gates it
        match = re.fullmatch(r"(clk|gated clock|path delay)\s+(-?\d+(?:\.\d+)?)", text)
        if match and section:
            value = float(match.group(2))
            slack[section] = min(value, slack.get(section, value))
            continue
        # the clock latency report of a corner: its total line gives the smallest and largest insertion
        # delay, and the other lines are read past
        match = re.fullmatch(r"latency (\w+)", text)
        if match:
            section = None
            corner = match.group(1)
            continue
        if corner:
            match = re.fullmatch(r"(-?\d+\.\d+)\s+(-?\d+\.\d+) latency", text)
            if match:
                low, high = float(match.group(1)), float(match.group(2))
                old_low, old_high = latency.get(corner, (low, high))
                latency[corner] = (min(low, old_low), max(high, old_high))
            continue
        match = re.fullmatch(r"(signal|routed) nets (\d+)", text)
        if match:
            counts[match.group(1)] = int(match.group(2))
            continue
        if text == "" or re.fullmatch(r"Group\s+Slack", text) or re.fullmatch(r"-+", text):
            continue
        raise Missing(f"{path}:{number}: unparsed line: {text}")
    for corner in CORNERS:
        for delay in ("max", "min"):
            if (corner, delay) not in slack:
                raise Missing(f"{path}: no {delay} slack at corner {corner}")
    for kind in ("signal", "routed"):
        if kind not in counts:
            raise Missing(f"{path}: no count of {kind} nets")
    for corner in CORNERS:
        if corner not in latency:
            raise Missing(f"{path}: no clock latency at corner {corner}")
    return slack, counts, latency


def read_drc(path):
    # the router writes one "violation type" line per violation, and an empty file when there is none
    if not path.is_file():
        raise Missing(f"{path}: missing")
    return sum(1 for line in path.read_text().splitlines() if line.startswith("violation type"))


def read_equiv(path):
    if not path.is_file():
        raise Missing(f"{path}: missing")
    lines = path.read_text().splitlines()
    exits = [line for line in lines if re.fullmatch(r"exit \d+", line)]
    if not exits:
        raise Missing(f"{path}: no exit status")
    return int(exits[-1].split()[1])


def block_figures(root, block):
    base = Path(root) / block
    logs = base / "logs" / "asap7" / block / "base"
    reports = base / "reports" / "asap7" / block / "base"
    final_path = logs / "6_report.json"
    final = read_json(final_path)
    route_path = logs / "5_2_route.json"
    route = read_json(route_path)
    slack, counts, latency = read_checks(reports / "6_checks.rpt")
    seconds_path = base / "seconds"
    if not seconds_path.is_file():
        raise Missing(f"{seconds_path}: missing")
    return {
        "cells": int(metric(final, final_path, "finish__design__instance__count__stdcell")),
        "area": float(metric(final, final_path, "finish__design__instance__area__stdcell")),
        "macros": int(metric(final, final_path, "finish__design__instance__count__macros")),
        "macro_area": float(metric(final, final_path, "finish__design__instance__area__macros")),
        "utilization": float(metric(final, final_path, "finish__design__instance__utilization")),
        "slack": slack,
        "latency": latency,
        "nets": counts["signal"],
        "routed": counts["routed"],
        "drc": read_drc(reports / "5_route_drc.rpt"),
        "drc_metric": int(metric(route, route_path, "detailedroute__route__drc_errors")),
        "equiv": read_equiv(base / "equiv" / "equiv.log"),
        "seconds": int(seconds_path.read_text().strip()),
    }


def faults(figures):
    found = []
    for (corner, delay), value in sorted(figures["slack"].items()):
        if value < 0:
            found.append(f"{'setup' if delay == 'max' else 'hold'} slack {value} ps at {corner}")
    if figures["routed"] != figures["nets"]:
        found.append(f"{figures['nets'] - figures['routed']} nets unrouted")
    if figures["drc"] or figures["drc_metric"]:
        found.append(f"{max(figures['drc'], figures['drc_metric'])} router DRC violations")
    if figures["equiv"] != 0:
        found.append(f"equivalence check exit {figures['equiv']}")
    if not 0 < figures["utilization"] <= 1:
        found.append(f"utilization {figures['utilization']}")
    return found


def main():
    if len(sys.argv) < 3:
        print("usage: summary.py PNR_DIR BLOCK...", file=sys.stderr)
        return 2
    root, blocks = sys.argv[1], sys.argv[2:]
    header = ("block", "cells", "area um2", "macros", "macro um2", "util %", "WC setup", "WC hold", "BC setup", "BC hold",
              "nets", "routed", "DRC", "equiv", "run s", "WC tree", "BC tree")
    print(" ".join(f"{name:>10}" for name in header))
    failed = False
    for block in blocks:
        try:
            figures = block_figures(root, block)
        except Missing as error:
            print(f"{block:>10} {error}")
            failed = True
            continue
        slack = figures["slack"]
        row = (block, figures["cells"], f"{figures['area']:.0f}", figures["macros"], f"{figures['macro_area']:.0f}",
               f"{100 * figures['utilization']:.1f}",
               slack[("WC", "max")], slack[("WC", "min")], slack[("BC", "max")], slack[("BC", "min")],
               figures["nets"], figures["routed"], figures["drc"],
               "pass" if figures["equiv"] == 0 else f"exit {figures['equiv']}", figures["seconds"],
               "{:.0f}-{:.0f}".format(*figures["latency"]["WC"]), "{:.0f}-{:.0f}".format(*figures["latency"]["BC"]))
        print(" ".join(f"{str(value):>10}" for value in row))
        for fault in faults(figures):
            print(f"{block:>10} fails: {fault}")
            failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
