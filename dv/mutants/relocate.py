"""Moves each mutant row to where its line now is, after the RTL changed since REV.

Usage: relocate.py REV. A row whose line text is found exactly once in the current file
gets that line number; a row whose line is gone, or is no longer unique, leaves the table
and is printed.
"""
import subprocess
import sys

rev = sys.argv[1]
table = "dv/mutants/mutants.tsv"
rows = open(table).read().rstrip("\n").split("\n")
kept = [rows[0]]
for row in rows[1:]:
    cells = row.split("\t")
    path, line = cells[2], int(cells[3])
    old_lines = subprocess.run(["git", "show", f"{rev}:{path}"], capture_output=True,
                               text=True, check=True).stdout.split("\n")
    text = old_lines[line - 1]
    now = open(path).read().split("\n")
    hits = [number + 1 for number, candidate in enumerate(now) if candidate == text]
    if len(hits) == 1:
        cells[3] = str(hits[0])
        kept.append("\t".join(cells))
    else:
        print(f"row {cells[0]} leaves: {path}:{line} {'gone' if not hits else 'not unique'}: {text.strip()}")
open(table, "w").write("\n".join(kept) + "\n")
