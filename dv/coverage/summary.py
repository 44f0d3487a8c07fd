#!/usr/bin/env python3
"""Line and branch coverage of the RTL from a merged Verilator coverage file.

Lines are those of the lcov file that verilator_coverage writes from the merged counts. Branches are
the arms of every if, else, case item and conditional operator, counted from the merged points.
Exits 1 when either total is below its minimum, a design file with code has no counts and is not listed, a top-level test or
unit testbench did not pass, a unit testbench was neither run nor left out with a reason, or a cover point of a
checker was not reached and is not listed with a reason, and 2 when the inputs cannot be read or a line of them
does not parse.
"""

import argparse
import fnmatch
import os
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
    """Line rules, and the unit testbenches, top-level tests and cover points left out, each with its reason."""
    rules = []
    units = {}
    tests = {}
    covers = {}
    with open(path, encoding="utf-8") as listing:
        for number, text in enumerate(listing, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 1)
            if len(parts) < 2:
                raise ValueError(f"{path}:{number}: an exclusion needs a reason")
            if parts[0].startswith("unit:"):
                units[parts[0][5:]] = parts[1]
                continue
            if parts[0].startswith("test:"):
                tests[parts[0][5:]] = parts[1]
                continue
            if parts[0].startswith("cover:"):
                covers[parts[0][6:]] = parts[1]
                continue
            pattern, first, last = parts[0], 0, 1 << 30
            if ":" in pattern:
                pattern, span = pattern.split(":", 1)
                first, _, end = span.partition("-")
                first = int(first)
                last = int(end) if end else first
            rules.append((pattern, first, last, parts[1], text))
    return rules, units, tests, covers


def excluded_by(rules, source, line):
    for index, (pattern, first, last, _, _) in enumerate(rules):
        if fnmatch.fnmatch(source, pattern) and first <= line <= last:
            return index
    return None


def read_statuses(items, result_line=False, data_dir=None):
    """Exit status of each run. A top-level test passes only with status 0, its PASS line in its log and its
    counts written."""
    statuses = []
    for item in items:
        name, _, status_file = item.partition("=")
        try:
            with open(status_file, encoding="utf-8") as status:
                value = status.read().strip()
        except OSError:
            value = "missing"
        if value == "0" and result_line:
            log = status_file[:-len(".rc")] + ".log" if status_file.endswith(".rc") else status_file + ".log"
            try:
                with open(log, encoding="utf-8", errors="replace") as text:
                    if f"PASS {name}" not in text.read().splitlines():
                        value = "0 without its PASS line"
            except OSError:
                value = "0 without a log"
        if value == "0" and data_dir:
            counts = os.path.join(data_dir, name + ".dat")
            if not os.path.exists(counts) or os.path.getsize(counts) == 0:
                value = "0 without counts"
        statuses.append((name, value))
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
    parser.add_argument("--all-units", default="", help="every unit testbench of the tree, run or left out")
    parser.add_argument("--all-tests", default="", help="every top-level test of the measured build, run or left out")
    parser.add_argument("--run-data", default="", help="folder of the top-level runs' counts, one NAME.dat each")
    parser.add_argument("--verdict", action="append", default=[],
                        help="NAME=FILE holding the runner's verdict on a top-level run: pass, known or fail")
    parser.add_argument("data")
    parser.add_argument("info")
    options = parser.parse_args()

    try:
        points, user = read_points(options.data)
        lines = read_lines(options.info)
        rules, left_out, tests_left_out, unreached = read_exclusions(options.exclude)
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
        runs = read_statuses(options.run, result_line=True, data_dir=options.run_data)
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
        print(f"no points and not listed: {source}, which holds only continuous assignments and instances")
    for source in unmeasured:
        print(f"not measured: {source}, which no run built")

    # A run that missed only the figures listed for it passed its checks and counts, as long as it left its
    # counts; the runner gives that verdict (dv/run_top_tests.sh).
    known = set()
    for item in options.verdict:
        name, _, verdict_file = item.partition("=")
        try:
            with open(verdict_file, encoding="utf-8") as verdict:
                if verdict.read().startswith("known"):
                    known.add(name)
        except OSError:
            pass
    counted = {name for name in known if options.run_data and
               os.path.exists(os.path.join(options.run_data, name + ".dat")) and
               os.path.getsize(os.path.join(options.run_data, name + ".dat")) > 0}
    failed_runs = [name for name, status in runs if status != "0" and name not in counted]
    known_runs = [name for name, status in runs if status != "0" and name in counted]
    print(f"\ntop-level tests: {len(runs) - len(failed_runs) - len(known_runs)} of {len(runs)} passed, "
          f"{len(known_runs)} known failures")
    for name, status in runs:
        if status != "0" and name in counted:
            print(f"  test {name}: known failure, exit status {status}, only listed figures missed")
        elif status != "0":
            print(f"  test {name}: exit status {status}, its counts end where it stopped")
    run_tests = {name for name, _ in runs}
    for name, reason in sorted(tests_left_out.items()):
        print(f"  left out: test {name}, {reason}")
    unlisted_tests = [name for name in options.all_tests.split() if name not in run_tests and name not in tests_left_out]
    for name in unlisted_tests:
        print(f"  neither run nor left out with a reason: test {name}")

    failed_units = [name for name, status in units if status != "0"]
    print(f"\nunit testbenches: {len(units) - len(failed_units)} of {len(units)} passed, each with its own scenarios reached")
    for name, status in units:
        if status != "0":
            print(f"  unit {name}: exit status {status}, its counts are partial or missing")
    run_units = {name for name, _ in units}
    for name, reason in sorted(left_out.items()):
        print(f"  left out: unit {name}, {reason}")
    unlisted_units = [name for name in options.all_units.split() if name not in run_units and name not in left_out]
    for name in unlisted_units:
        print(f"  neither run nor left out with a reason: unit {name}")

    # The checkers' cover points are those of the test plan. Points of the testbenches' own covergroups
    # are counted but do not decide the result, because each bench fails on a scenario it missed.
    checker_points = defaultdict(int)
    bench_points = [0, 0]
    for (source, line, name), count in user.items():
        if source.startswith(options.root):
            checker_points[(name, source, line)] += count
        else:
            bench_points[0] += count > 0
            bench_points[1] += 1
    by_name = defaultdict(int)
    for (name, _, _), count in checker_points.items():
        by_name[name] += count
    missed = sorted(name for name, count in by_name.items() if count == 0 and name not in unreached)
    listed = sorted(name for name, count in by_name.items() if count == 0 and name in unreached)
    print(f"\ncover points of the checkers: {sum(1 for count in by_name.values() if count)} of {len(by_name)} reached")
    for (name, source, line), count in sorted(checker_points.items()):
        state = "hit" if count else ("listed" if name in unreached else "not reached")
        print(f"  {state:<11} {count:>8}  {source}:{line} {name}")
    for name in listed:
        print(f"  listed: {name}, {unreached[name]}")
    for name in sorted(set(unreached) - set(by_name)):
        print(f"  listed but not built: {name}, {unreached[name]}")
    print(f"cover points of the testbenches' covergroups: {bench_points[0]} of {bench_points[1]} reached")

    cpu = [0, 0]
    for index, items in enumerate((options.run, options.unit)):
        for item in items:
            status_file = item.partition("=")[2]
            try:
                with open(status_file[:-len(".rc")] + ".cpu", encoding="utf-8") as seconds:
                    cpu[index] += int(seconds.read().strip() or 0)
            except (OSError, ValueError):
                pass
    print(f"\nCPU time: {cpu[0]} s in the top-level tests, {cpu[1]} s in the unit testbenches with their builds")

    worst = sorted(per_file.items(), key=lambda item: item[1][0] - item[1][1] + item[1][2] - item[1][3])[:5]
    print("\nmost lines and branches missed: " + ", ".join(source for source, _ in worst))

    failed = (line_total < options.min_line or arm_total < options.min_branch or bool(unmeasured) or
              bool(uncountable) or
              bool(failed_units) or bool(failed_runs) or bool(unlisted_units) or bool(unlisted_tests) or
              bool(missed))
    verdict = "FAIL" if failed else "PASS"
    print(f"\n{verdict} coverage: lines {line_total:.1f}% (minimum {options.min_line:g}%), "
          f"branches {arm_total:.1f}% (minimum {options.min_branch:g}%), "
          f"{len(unmeasured) + len(uncountable)} design files with code not measured, "
          f"{len(failed_runs)} top-level tests and {len(failed_units)} unit testbenches failed, "
          f"{len(unlisted_units)} unit testbenches and {len(unlisted_tests)} tests unlisted, "
          f"{len(missed)} cover points missed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
