#!/usr/bin/env python3
"""Replace one line of a file copy with its mutant text.

The line is found by its old text: at the recorded line number, or, when
edits above it have moved it, at the nearest line holding exactly that
text. Exit status 1 means the line is gone.
"""

import sys

path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
with open(path) as handle:
    lines = handle.read().split("\n")
matches = [index for index, text in enumerate(lines) if text.strip() == old]
if not matches:
    sys.exit(1)
index = min(matches, key=lambda candidate: abs(candidate - (number - 1)))
current = lines[index]
indent = current[: len(current) - len(current.lstrip())]
lines[index] = indent + new
with open(path, "w") as handle:
    handle.write("\n".join(lines))
if index != number - 1:
    print(f"apply: {path} line moved from {number} to {index + 1}")
