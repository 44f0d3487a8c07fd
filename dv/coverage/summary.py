#!/usr/bin/env python3
"""Line and branch coverage of the RTL from a merged Verilator coverage file.

Lines are those of the lcov file that verilator_coverage writes from the merged counts. Branches are
the arms of every if, else, case item and conditional operator, counted from the merged points.
Exits 1 when either total is below its minimum, a design file with code has no counts, or a top-level
test or unit testbench did not pass, and 2 when the inputs cannot be read or a line of them does not parse.
"""

import argparse
import fnmatch
import re
import sys
from collections import defaultdict

ARMS = {"if", "elsif", "else", "case", "cond_then", "cond_else"}
INFO_KEYS = ("TN:", "SF:", "DA:", "FN:", "FNDA:", "FNF:", "FNH:", "BRDA:", "BRF:", "BRH:", "LF:", "LH:", "end_of_record")
# Verilator counts procedural code only. A file of continuous assignments and instances has no points.
PROCEDURAL = re.compile(r"^\s*(always\w*|initial|final|function|task)\b", re.MULTILINE)
ASSIGN = re.compile(r"^\s*assign\b", re.MULTILINE)


def read_points(path):
    points = defaultdict(int)
    user = defaultdict(int)
    with open(path, encoding="utf-8", errors="replace") as data:
        for number, text in enumerate(data, 1):
            if text.startswith("#") or not text.strip():
                continue
            if not text.startswith("C '") or "' " not in text:
                raise ValueError(f"{path}:{number}: not a coverage point")
            key, _, count = text.rstrip("\n").rpartition("' ")
            fields = dict(item.split("\x02", 1) for item in key[3:].split("\x01") if "\x02" in item)
            if "f" not in fields or "l" not in fields or "t" not in fields:
                raise ValueError(f"{path}:{number}: a point without file, line or type")
            kind = fields.get("t", "")
            source = fields.get("f", "")
            line = int(fields.get("l", "0"))
            if kind == "user":
                user[(source, line, fields.get("o", ""))] += int(count)
            elif kind == "branch" or (kind == "line" and fields.get("o") in ARMS):
                points[(source, line, fields.get("n", ""), fields.get("o", ""))] += int(count)
    return points, user


def read_lines(path):
    lines = defaultdict(int)
    source = None
    with open(path, encoding="utf-8") as info:
        for text in info:
            text = text.strip()
            if text.startswith("SF:"):
                source = text[3:]
            elif text.startswith("DA:") and source is not None:
                number, count = text[3:].split(",")[:2]
                lines[(source, int(number))] = max(lines[(source, int(number))], int(count))
            elif text and not text.startswith(INFO_KEYS):
                raise ValueError(f"{path}: line '{text}' does not parse")
    return lines


def read_exclusions(path):
    rules = []
    with open(path, encoding="utf-8") as listing:
        for number, text in enumerate(listing, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 1)
            if len(parts) < 2:
                sys.exit(f"{path}:{number}: an exclusion needs a reason")
            pattern, first, last = parts[0], 0, 1 << 30
            if ":" in pattern:
                pattern, span = pattern.split(":", 1)
                first, _, end = span.partition("-")
                first = int(first)
                last = int(end) if end else first
            rules.append((pattern, first, last, parts[1], text))
    return rules


def excluded_by(rules, source, line):
    for index, (pattern, first, last, _, _) in enumerate(rules):
        if fnmatch.fnmatch(source, pattern) and first <= line <= last:
            return index
    return None


def read_statuses(items):
    statuses = []
    for item in items:
        name, _, status_file = item.partition("=")
        try:
            with open(status_file, encoding="utf-8") as status:
                statuses.append((name, status.read().strip()))
        except OSError:
            statuses.append((name, "missing"))
    return statuses


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--min-line", type=float, required=True)
    parser.add_argument("--min-branch", type=float, required=True)
    parser.add_argument("--root", default="rtl/")
    parser.add_argument("--design", required=True)
    parser.add_argument("--build", default="", help="parameters of the measured top-level build")
    parser.add_argument("--unit", action="append", default=[], help="NAME=FILE holding the exit status of a unit run")
    parser.add_argument("--run", action="append", default=[], help="NAME=FILE holding the exit status of a top-level run")
    parser.add_argument("data")
    parser.add_argument("info")
    options = parser.parse_args()

    try:
        points, user = read_points(options.data)
        lines = read_lines(options.info)
        rules = read_exclusions(options.exclude)
        with open(options.design, encoding="utf-8") as listing:
            design = [name.strip() for name in listing if name.strip().endswith(".sv")]
        unmeasured = []
        uncountable = []
        for source in design:
            with open(source, encoding="utf-8") as text:
                body = text.read()
            if excluded_by(rules, source, 0) is not None:
                continue
            if PROCEDURAL.search(body):
                unmeasured.append(source)
            elif ASSIGN.search(body):
                uncountable.append(source)
        units = read_statuses(options.unit)
        runs = read_statuses(options.run)
    except (OSError, ValueError) as error:
        print(f"coverage: cannot read the inputs: {error}")
        return 2

    removed = [0] * len(rules)
    per_file = defaultdict(lambda: [0, 0, 0, 0])
    for (source, line), count in lines.items():
        if not source.startswith(options.root):
            continue
        rule = excluded_by(rules, source, line)
        if rule is not None:
            removed[rule] += 1
            continue
        per_file[source][0] += count > 0
        per_file[source][1] += 1
    for (source, line, _, _), count in points.items():
        if not source.startswith(options.root) or excluded_by(rules, source, line) is not None:
            continue
        per_file[source][2] += count > 0
        per_file[source][3] += 1
    if not per_file:
        print(f"coverage: no points under {options.root} in {options.data}")
        return 2
    unmeasured = [source for source in unmeasured if source not in per_file]

    if options.build:
        print(f"top-level build: {options.build}\n")
    print(f"{'file':<48} {'lines':>15} {'branches':>15}")
    totals = [0, 0, 0, 0]
    for source in sorted(per_file):
        line_hit, line_all, arm_hit, arm_all = per_file[source]
        totals = [a + b for a, b in zip(totals, per_file[source])]
        print(f"{source:<48} {line_hit:>5}/{line_all:<5} {percent(line_hit, line_all):5.1f}% "
              f"{arm_hit:>5}/{arm_all:<5} {percent(arm_hit, arm_all):5.1f}%")
    line_total = percent(totals[0], totals[1])
    arm_total = percent(totals[2], totals[3])
    print(f"{'total':<48} {totals[0]:>5}/{totals[1]:<5} {line_total:5.1f}% "
          f"{totals[2]:>5}/{totals[3]:<5} {arm_total:5.1f}%")

    print("\nexclusions (lines removed, rule)")
    for count, rule in zip(removed, rules):
        print(f"{count:>6}  {rule[4]}")

    for source in uncountable:
        print(f"no points: {source}, which holds only continuous assignments and instances")
    for source in unmeasured:
        print(f"not measured: {source}, which no run built")

    failed_runs = [name for name, status in runs if status != "0"]
    print(f"\ntop-level tests: {len(runs) - len(failed_runs)} of {len(runs)} passed")
    for name, status in runs:
        if status != "0":
            print(f"  test {name}: exit status {status}, its counts end where it stopped")

    failed_units = [name for name, status in units if status != "0"]
    print(f"\nunit testbenches: {len(units) - len(failed_units)} of {len(units)} passed, each with its own scenarios reached")
    for name, status in units:
        if status != "0":
            print(f"  unit {name}: exit status {status}, its counts are partial or missing")

    missed = sorted(key for key, count in user.items() if count == 0)
    print(f"\ncover points: {len(user) - len(missed)} of {len(user)} reached")
    for (source, line, name), count in sorted(user.items()):
        print(f"  {'hit' if count else 'not reached':<11} {count:>8}  {source}:{line} {name}")

    worst = sorted(per_file.items(), key=lambda item: item[1][0] - item[1][1] + item[1][2] - item[1][3])[:5]
    print("\nmost lines and branches missed: " + ", ".join(source for source, _ in worst))

    failed = line_total < options.min_line or arm_total < options.min_branch or bool(unmeasured) or bool(failed_units) or bool(failed_runs)
    verdict = "FAIL" if failed else "PASS"
    print(f"\n{verdict} coverage: lines {line_total:.1f}% (minimum {options.min_line:g}%), "
          f"branches {arm_total:.1f}% (minimum {options.min_branch:g}%), {len(unmeasured)} design files not measured, "
          f"{len(failed_runs)} top-level tests and {len(failed_units)} unit testbenches failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
