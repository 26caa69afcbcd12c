#!/usr/bin/env python3
"""Apply one mutant row to a file: replace the drawn line, found at its number or, if the
file has moved since the draw, as the line with the drawn text nearest that number.
Exit 1 if the text is gone."""
import sys

path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
where = [i for i, text in enumerate(lines) if text.strip() == old]
if not where:
    sys.exit(1)
at = min(where, key=lambda i: abs(i - (line - 1)))
indent = lines[at][: len(lines[at]) - len(lines[at].lstrip())]
lines[at] = indent + new
open(path, "w").write("\n".join(lines))
