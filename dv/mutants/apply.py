#!/usr/bin/env python3
"""Apply one row of the mutant table to a copy of the tree.

The line number of a row belongs to the file as it was when the row was
committed. The line is followed through later edits by a diff of that version
against the file now, so a row stays valid while other lines move. The line is
gone when the diff changed it; then nothing is applied. Prints the line number
in the file now, or "gone".
"""
import difflib
import subprocess
import sys


def git(*words):
    result = subprocess.run(["git", *words], capture_output=True, text=True)
    return result.stdout if result.returncode == 0 else None


def row_commit(table, row_text):
    """The commit that added this row to the table, or None if it is not committed."""
    blame = git("blame", "--porcelain", "--", table)
    if blame is None:
        return None
    commit = None
    for text in blame.split("\n"):
        if text and not text.startswith("\t") and len(text.split()[0]) == 40:
            commit = text.split()[0]
        elif text.startswith("\t") and text[1:] == row_text:
            return None if set(commit) == {"0"} else commit
    return None


def follow(table, row_text, path, number, old):
    with open(path) as handle:
        now = handle.read().split("\n")
    commit = row_commit(table, row_text)
    then = git("show", f"{commit}:{path}") if commit else None
    if then is None:
        # no history to follow: the number is taken as it stands
        return number if 0 < number <= len(now) and now[number - 1].strip() == old else None
    then = then.split("\n")
    if not (0 < number <= len(then) and then[number - 1].strip() == old):
        return None
    matcher = difflib.SequenceMatcher(None, then, now, autojunk=False)
    for tag, first_then, last_then, first_now, _ in matcher.get_opcodes():
        if tag == "equal" and first_then <= number - 1 < last_then:
            return first_now + (number - 1 - first_then) + 1
    return None


def main():
    table, ident, copy = sys.argv[1:4]
    with open(table) as handle:
        rows = [text.rstrip("\n") for text in handle if text.startswith(ident + "\t")]
    if len(rows) != 1:
        sys.exit(f"apply: no single row {ident} in {table}")
    _, path, number, _, old, new, _ = rows[0].split("\t")
    found = follow(table, rows[0], path, int(number), old)
    if found is None:
        print("gone")
        return
    target = f"{copy}/{path}"
    with open(target) as handle:
        lines = handle.read().split("\n")
    text = lines[found - 1]
    lines[found - 1] = text[: len(text) - len(text.lstrip())] + new
    with open(target, "w") as handle:
        handle.write("\n".join(lines))
    print(found)


if __name__ == "__main__":
    main()
