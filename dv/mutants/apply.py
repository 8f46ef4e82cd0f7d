#!/usr/bin/env python3
"""Replace one line of a file copy, checking that it still holds the old text."""

import sys

path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
with open(path) as handle:
    lines = handle.read().split("\n")
current = lines[number - 1]
if current.strip() != old:
    sys.exit(1)
indent = current[: len(current) - len(current.lstrip())]
lines[number - 1] = indent + new
with open(path, "w") as handle:
    handle.write("\n".join(lines))
