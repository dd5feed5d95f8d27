"""Turns drawn lines (kind:file:line:text) into rows of the mutant table."""
import sys

# Fixed operator list, tried in order; the first that changes the line is used
OPERATORS = [
    ("==", "!="), ("!=", "=="), ("&&", "||"), ("||", "&&"),
    (" < ", " <= "), (" > ", " >= "), (" + 1", " - 1"), (" - 1", " + 1"),
    ("1'b1", "1'b0"), ("1'b0", "1'b1"), ("= !", "= "), ("(!", "("),
]

unit, test, table = sys.argv[1:4]
import re
# New rows continue after the highest id, so ids stay unique when a row leaves
rows = max([int(m) for m in re.findall(r"^M(\d+)\t", open(table).read(), re.M)] or [0])
with open(table, "a") as out:
    for drawn in sys.stdin.read().splitlines():
        kind, path, line, text = drawn.split(":", 3)
        old = text.strip()
        for before, after in OPERATORS:
            if before in old:
                rows += 1
                new = old.replace(before, after, 1)
                out.write(f"M{rows:02d}\t{unit}\t{path}\t{line}\t{kind}\t{old}\t{new}\t{test}\n")
                break
