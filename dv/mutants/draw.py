#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutant table.

Each unit gets a share of the total by its size in lines of logic, half of it
from control lines and half from data lines. The candidate lines of a class are
put in order by shuf with a random source made from a fixed seed, and the first
ones not already in the table are taken. Each taken line gets one operator from
OPERATORS, picked by a hash of the seed and the line. Rows already in the table
(commented-out rows included) are never changed or drawn again, so a later
draw only adds rows.

Only expressions are changed: the right side of an assignment, an if condition,
a return value, or a continuation line of one of these. Comments, declarations,
assertions, port lists, instance connections, loop headers, case labels, reset
conditions and code for simulation only are never drawn.
"""
import argparse
import glob
import hashlib
import os
import re
import subprocess
import sys
import tempfile

# unit name, file patterns, make target of its test
UNITS = [
    ("ingress", ["rtl/front/idl_ingress*.sv"], "unit-ingress"),
    ("bucket_map", ["rtl/front/idl_bucket_map.sv", "rtl/front/idl_xbar_*.sv"], "unit-bucket_map"),
    ("mem_port", ["rtl/front/idl_mem_port*.sv"], "unit-mem_port"),
    ("regs", ["rtl/front/idl_regs*.sv"], "unit-regs"),
    ("tag_pipe", ["rtl/slice/idl_tag_pipe*.sv"], "unit-tag_pipe"),
    ("mshr", ["rtl/slice/idl_mshr.sv"], "unit-mshr"),
    ("wbb", ["rtl/slice/idl_wbb.sv"], "unit-wbb"),
    ("data_array", ["rtl/slice/idl_data_array*.sv", "rtl/slice/idl_ecc_*.sv"], "unit-data_array"),
    ("walker", ["rtl/slice/idl_walker.sv", "rtl/slice/idl_tag_pipe_walk.sv"], "unit-slice"),
    ("reconfig", ["rtl/reconfig/idl_*.sv"], "unit-reconfig"),
    ("atomic", ["rtl/slice/idl_atomic*.sv"], "unit-atomic"),
    ("hold_queue", ["rtl/front/idl_hold_queue.sv"], "unit-bucket_map"),
    ("rsv_store", ["rtl/slice/idl_rsv_store*.sv"], "unit-rsv_store"),
    ("slice", ["rtl/slice/idl_slice*.sv"], "unit-slice"),
]

# fixed operator list: name, pattern on the expression, replacement
OPERATORS = [
    ("eq", r"(?<![=!<>])==(?!=)", "!="),
    ("ne", r"!=(?!=)", "=="),
    ("and", r"&&", "||"),
    ("or", r"\|\|", "&&"),
    ("lt", r"(?<![<'])<(?![<=])", "<="),
    ("le", r"<=", "<"),
    ("gt", r"(?<![>\-=])>(?![>=])", ">="),
    ("ge", r"(?<![>])>=", ">"),
    ("add", r"(?<=\s)\+(?=\s)", "-"),
    ("sub", r"(?<=\s)-(?=\s)", "+"),
    ("bitand", r"(?<=\s)&(?=\s)", "|"),
    ("bitor", r"(?<=\s)\|(?=\s)", "&"),
    ("xor", r"(?<=\s)\^(?=\s)", "|"),
    ("not", r"!(?!=)", ""),
    ("inv", r"~(?![&|^])", ""),
    ("one", r"1'b1", "1'b0"),
    ("zero", r"1'b0", "1'b1"),
    ("fill1", r"(?<![\w'])'1\b", "'0"),
    ("fill0", r"(?<![\w'])'0\b", "'1"),
]

# a target named with one of these words is control; any other assigned target is data
CONTROL_WORDS = {
    "valid", "ready", "state", "count", "credit", "ptr", "head", "tail", "full", "empty", "grant", "lock", "busy",
    "stall", "hold", "pending", "hit", "match", "fire", "push", "pop", "sel", "enable", "en", "done", "ack",
    "accept", "replay", "conflict", "wait", "start", "stop", "live", "request", "go", "take", "block", "free",
    "retire", "drain", "draining", "turn", "last", "first", "owner", "older", "order", "ok", "idx", "running",
    "cooldown", "favour", "phase", "mode", "event", "pulse", "load", "advance", "issue", "want", "room", "allow",
    "stalled", "beat", "hazard", "clash", "prefer", "alloc", "rerun", "pass", "waiting", "inflight", "active",
    "blocked", "we", "re", "filled", "change",
}
# widths of casts and part-select ranges are constant, so no operator is drawn inside them
CONSTANT_PART = re.compile(r"\([^()]*\)'|\[[^\[\]]*:[^\[\]]*\]")
DECLARATION = re.compile(
    r"^\s*(localparam|parameter|typedef|input|output|inout|logic|wire|reg|bit|byte|int|integer|"
    r"longint|shortint|genvar|import|var|automatic|static|const)\b")
TYPED_DECLARATION = re.compile(
    r"^\s*([A-Za-z_]\w*(::\w+)?)\s*(#\s*\(.*\)\s*)?(\[[^\]]*\]\s*)*\s+[A-Za-z_]\w*\s*(\[[^\]]*\]\s*)*(;|=|,|\()")
KEYWORDS = {
    "assign", "if", "else", "return", "case", "casez", "unique", "unique0", "priority", "for", "begin",
    "end", "default", "always", "always_ff", "always_comb", "always_latch", "endcase", "foreach", "while",
}
ASSERTION = re.compile(
    r"\b(assert|assume|cover|property|endproperty|sequence|endsequence|restrict|expect)\b|"
    r"\$(error|fatal|warning|info|display|write|stop|finish)\b")
SKIPPED_START = re.compile(
    r"^\s*(\.|\)|module\b|endmodule\b|function\b|endfunction\b|task\b|endtask\b|for\b|"
    r"(unique0?\s+|priority\s+)?case[zx]?\b|endcase\b|default\b|`)")
ASSIGNMENT = re.compile(
    r"^(\s*(?:assign\s+)?[A-Za-z_][^=<>!;?]*?\s*(?:<=|[+\-|&^]?=)(?!=)\s*)(.*)$")
CONDITION = re.compile(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*\()")
RETURN = re.compile(r"^(\s*return\s+)(.*)$")


def strip_comment(text):
    return text.split("//", 1)[0].rstrip()


def paren_balance(text):
    return text.count("(") - text.count(")")


def expression_lines(path):
    """Yield (line number, text, start, end, statement kind, target) for each drawable line."""
    with open(path) as handle:
        lines = handle.read().split("\n")
    in_comment = False
    header = False
    typedef = 0
    skip_until_semicolon = False
    open_statement = None
    open_balance = 0
    conditional = []
    for number, raw in enumerate(lines, 1):
        text = raw
        # code for simulation only (`ifndef SYNTHESIS) is no part of the design
        directive = re.match(r"^\s*`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", text)
        if directive:
            word, name = directive.groups()
            if word in ("ifdef", "ifndef"):
                conditional.append([name == "SYNTHESIS", word == "ifndef" and name == "SYNTHESIS"])
            elif word in ("else", "elsif") and conditional:
                guard, skipping = conditional[-1]
                conditional[-1][1] = guard and word == "else" and not skipping
            elif word == "endif" and conditional:
                conditional.pop()
            continue
        if any(skipping for _, skipping in conditional):
            continue
        if in_comment:
            if "*/" not in text:
                continue
            in_comment = False
            text = " " * (text.index("*/") + 2) + text[text.index("*/") + 2:]
        if "/*" in text:
            before, after = text.split("/*", 1)
            if "*/" not in after:
                in_comment = True
                text = before
            else:
                text = before + " " * (len(after.split("*/", 1)[0]) + 4) + after.split("*/", 1)[1]
        code = strip_comment(text)
        if not code.strip():
            continue
        if header:
            if re.search(r"\)\s*;", code):
                header = False
            continue
        if re.match(r"^\s*(module|interface|package)\b", code):
            header = not code.rstrip().endswith(";") or not re.search(r"\)\s*;", code)
            if re.match(r"^\s*package\b", code):
                header = False
            continue
        if typedef or re.match(r"^\s*typedef\b", code):
            typedef += code.count("{") - code.count("}")
            continue
        if skip_until_semicolon or ASSERTION.search(code):
            skip_until_semicolon = not code.rstrip().endswith(";")
            open_statement = None
            continue
        if open_statement is not None:
            kind, target = open_statement
            open_balance += paren_balance(code)
            if kind == "condition" and open_balance <= 0:
                close = len(code)
                depth = open_balance
                while depth < 0 and close > 0:
                    close = code.rindex(")", 0, close)
                    depth += 1
                yield number, raw, 0, close, kind, target
                open_statement = None
                continue
            yield number, raw, 0, len(code), kind, target
            if code.rstrip().endswith(";"):
                open_statement = None
            continue
        if SKIPPED_START.match(code) or DECLARATION.match(code):
            continue
        typed = TYPED_DECLARATION.match(code)
        if typed and typed.group(1) not in KEYWORDS:
            continue
        condition = CONDITION.match(code)
        if condition:
            # reset branches are left alone: every test starts with a reset, so such a fault tells nothing
            if re.match(r"^[\s(!|]*\w*rst\w*[\s)|!]*(\|\|.*)?\)\s*begin", code[condition.end():]):
                continue
            start = condition.end()
            depth = 1
            end = None
            for index in range(start, len(code)):
                if code[index] == "(":
                    depth += 1
                elif code[index] == ")":
                    depth -= 1
                    if depth == 0:
                        end = index
                        break
            if end is None:
                open_statement = ("condition", "if")
                open_balance = depth
                end = len(code)
            yield number, raw, start, end, "condition", "if"
            continue
        returned = RETURN.match(code)
        assignment = ASSIGNMENT.match(code)
        if returned:
            start, kind, target = returned.end(1), "return", "return"
        elif assignment:
            start, kind = assignment.end(1), "assign"
            target = re.sub(r"^\s*(assign\s+)?", "", assignment.group(1)).split("<=")[0].split("=")[0].strip()
        else:
            continue
        yield number, raw, start, len(code), kind, target
        if not code.rstrip().endswith(";"):
            open_statement = (kind, target)
            open_balance = 0


def classify(kind, target):
    if kind == "condition":
        return "control"
    target = re.sub(r"^\w+\s*:\s*", "", target)
    names = re.findall(r"[A-Za-z_]\w*", re.sub(r"\[[^\]]*\]", "", target))
    if not names:
        return "data"
    parts = set(names[-1].lower().split("_")) | set(names[0].lower().split("_"))
    suffixed = any(part.endswith(("valid", "ready", "full", "empty", "count", "ptr", "state")) for part in parts)
    return "control" if suffixed or parts & CONTROL_WORDS else "data"


def candidates(unit, patterns, seed):
    rows = []
    for pattern in patterns:
        for path in sorted(glob.glob(pattern)):
            for number, raw, start, end, kind, target in expression_lines(path):
                span = CONSTANT_PART.sub(lambda m: "#" * len(m.group(0)), raw[start:end])
                applicable = [(name, pattern_, new) for name, pattern_, new in OPERATORS if re.search(pattern_, span)]
                if not applicable:
                    continue
                digest = hashlib.sha256(f"{seed}:{path}:{number}".encode()).digest()
                name, pattern_, new = applicable[int.from_bytes(digest[:4], "big") % len(applicable)]
                hit = re.search(pattern_, span)
                mutated = raw[:start + hit.start()] + new + raw[start + hit.end():]
                if mutated.strip() == raw.strip():
                    continue
                rows.append({"file": path, "line": number, "class": classify(kind, target),
                             "old": raw.strip(), "new": mutated.strip(), "operator": name})
    return rows


def logic_lines(patterns):
    total = 0
    for pattern in patterns:
        for path in glob.glob(pattern):
            with open(path) as handle:
                total += sum(1 for text in handle if strip_comment(text).strip())
    return total


def shuffle(keys, seed):
    """Order keys with shuf, fed a random source made from the seed."""
    source = b""
    block = seed.encode()
    while len(source) < (1 << 20):
        block = hashlib.sha256(block).digest()
        source += block
    with tempfile.NamedTemporaryFile() as random_source:
        random_source.write(source)
        random_source.flush()
        result = subprocess.run(["shuf", f"--random-source={random_source.name}"], input="\n".join(keys) + "\n",
                                capture_output=True, text=True, check=True)
    return result.stdout.split()


def shares(total, sizes):
    """Largest-remainder shares of total by size, at least one each."""
    names = list(sizes)
    rest = total - len(names)
    whole = sum(sizes.values())
    exact = {name: rest * sizes[name] / whole for name in names}
    share = {name: 1 + int(exact[name]) for name in names}
    order = sorted(names, key=lambda name: exact[name] - int(exact[name]), reverse=True)
    for name in order[: total - sum(share.values())]:
        share[name] += 1
    return share


def read_table(path):
    header, rows, dropped = [], [], []
    if not os.path.exists(path):
        return header, rows, dropped
    with open(path) as handle:
        for text in handle:
            text = text.rstrip("\n")
            if not text:
                continue
            if text.startswith("#"):
                fields = text.lstrip("# ").split("\t")
                if len(fields) >= 7:
                    dropped.append(fields)
                else:
                    header.append(text)
                continue
            fields = text.split("\t")
            if fields[0] != "id":
                rows.append(fields)
    return header, rows, dropped


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--total", type=int, default=30)
    parser.add_argument("--seed", default="idabel-llc")
    parser.add_argument("--dry-run", action="store_true", help="print the new rows only")
    parser.add_argument("--unit", help="draw only for this unit")
    parser.add_argument("--rows", type=int,
                        help="with --unit: rows to add beyond those it has, half control, for killed rows retired as gone")
    args = parser.parse_args()
    if args.rows is not None and not args.unit:
        parser.error("--rows needs --unit")
    if args.unit and args.unit not in [name for name, _, _ in UNITS]:
        parser.error(f"no unit {args.unit}")

    header, rows, dropped = read_table(args.table)
    taken = {(row[1], row[4]) for row in rows + dropped}
    sizes = {name: logic_lines(patterns) for name, patterns, _ in UNITS}
    share = shares(args.total, sizes)

    # control gets the odd row of every other odd share, so the whole table is half and half
    odd = 0
    new_rows = []
    for name, patterns, test in UNITS:
        count = share[name]
        control = count // 2
        if count % 2:
            control += 1 if odd % 2 == 0 else 0
            odd += 1
        if args.unit and name != args.unit:
            continue
        wanted = {"control": control, "data": count - control}
        have = [row for row in rows if row[0].rsplit("-", 1)[0] == name]
        for row in have:
            wanted[row[3]] = wanted.get(row[3], 0) - 1
        if args.rows is not None:
            wanted = {"control": args.rows - args.rows // 2, "data": args.rows // 2}
        pool = candidates(name, patterns, args.seed)
        by_key = {f"{row['file']}:{row['line']}": row for row in pool}
        order = [by_key[key] for key in shuffle(list(by_key), f"{args.seed}:{name}")]
        order = [row for row in order if (row["file"], row["old"]) not in taken]
        picked = []
        for kind in ("control", "data"):
            picked += [row for row in order if row["class"] == kind][: max(wanted[kind], 0)]
        # a unit short of one class makes it up from the other
        short = sum(max(value, 0) for value in wanted.values()) - len(picked)
        picked += [row for row in order if row not in picked][:short]
        if len(picked) < sum(max(value, 0) for value in wanted.values()):
            sys.exit(f"draw: unit {name} has too few candidate lines")
        serial = max([int(row[0].rsplit("-", 1)[1]) for row in have] +
                     [int(row[0].rsplit("-", 1)[1]) for row in dropped if row[0].rsplit("-", 1)[0] == name] + [0])
        for row in sorted(picked, key=lambda row: (row["file"], row["line"])):
            serial += 1
            new_rows.append([f"{name}-{serial}", row["file"], str(row["line"]), row["class"], row["old"], row["new"],
                             test])

    if args.dry_run:
        for row in new_rows:
            print("\t".join(row))
        return
    exists = os.path.exists(args.table)
    with open(args.table, "a") as handle:
        if not exists:
            handle.write("# Deliberate one-line faults for testing the tests. Each is applied by run.sh to a copy\n")
            handle.write("# of the tree, never to rtl/, and its test must fail. Rows are only added; a row that does\n")
            handle.write("# not build or whose line is gone is commented out with its reason, not deleted.\n")
            handle.write("\t".join(["id", "file", "line", "class", "old", "new", "test"]) + "\n")
        for row in new_rows:
            handle.write("\t".join(row) + "\n")
    print(f"draw: {len(new_rows)} rows added to {args.table}")


if __name__ == "__main__":
    main()
