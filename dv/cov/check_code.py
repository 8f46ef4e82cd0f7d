#!/usr/bin/env python3
"""Line and branch coverage of the RTL from merged coverage data."""

import argparse
import re
import sys
from collections import defaultdict

POINT = re.compile(r"^C '(.*)' (\d+)$")


def parse_point(text):
    """Split a point key into its fields; the separators are \\001 and \\002."""
    fields = {}
    for item in text.split("\001")[1:]:
        key, _, value = item.partition("\002")
        fields[key] = value
    return fields


def line_numbers(fields):
    spans = fields.get("S")
    if not spans:
        return [int(fields["l"])]
    numbers = []
    for span in spans.split(","):
        low, _, high = span.partition("-")
        numbers.extend(range(int(low), int(high or low) + 1))
    return numbers


def read_exclusions(path):
    exclusions = {}
    problems = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.strip()
            if not text or text.startswith("#"):
                continue
            match = re.match(r"^(\S+):(\d+)\s+(\S.*)$", text)
            if not match:
                problems.append(f"{path}:{number}: not FILE:LINE REASON: {text}")
                continue
            exclusions[(match.group(1), int(match.group(2)))] = match.group(3)
    return exclusions, problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data", help="merged coverage data")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--root", default="rtl/")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--missed", help="write the uncovered lines and branches here")
    args = parser.parse_args()

    exclusions, problems = read_exclusions(args.exclusions)
    lines = defaultdict(int)
    branches = defaultdict(int)
    used = set()
    unparsed = 0
    points = 0
    with open(args.data, encoding="latin-1") as handle:
        header = handle.readline()
        if not header.startswith("# SystemC::Coverage"):
            problems.append(f"{args.data}: not coverage data")
        for raw in handle:
            match = POINT.match(raw.rstrip("\n"))
            if not match:
                unparsed += 1
                continue
            fields = parse_point(match.group(1))
            kind = fields.get("t")
            if kind not in ("line", "branch"):
                continue
            source = fields.get("f", "")
            if not source.startswith(args.root):
                continue
            points += 1
            count = int(match.group(2))
            first = int(fields["l"])
            if (source, first) in exclusions:
                used.add((source, first))
                continue
            # A branch is an if or else arm, a ?: arm, or a case item
            if kind == "branch" or fields.get("o") == "case":
                key = (source, first, fields.get("n"), fields.get("o"), fields.get("S", ""))
                branches[key] += count
            for number in line_numbers(fields):
                if (source, number) in exclusions:
                    used.add((source, number))
                    continue
                lines[(source, number)] = max(lines[(source, number)], count)

    if unparsed:
        problems.append(f"{args.data}: {unparsed} lines not parsed")
    if points == 0:
        problems.append(f"{args.data}: no line or branch points under {args.root}")
    for key in sorted(set(exclusions) - used):
        problems.append(f"exclusion {key[0]}:{key[1]} matches no coverage point")

    line_hit = sum(1 for count in lines.values() if count > 0)
    branch_hit = sum(1 for count in branches.values() if count > 0)
    line_pct = 100.0 * line_hit / len(lines) if lines else 0.0
    branch_pct = 100.0 * branch_hit / len(branches) if branches else 0.0

    if args.missed:
        with open(args.missed, "w") as out:
            for (source, number), count in sorted(lines.items()):
                if count == 0:
                    out.write(f"line {source}:{number}\n")
            for key, count in sorted(branches.items(), key=lambda item: (item[0][0], item[0][1])):
                if count == 0:
                    out.write(f"branch {key[0]}:{key[1]} {key[3]}\n")

    # Per-file figures, lowest first
    per_file = defaultdict(lambda: [0, 0, 0, 0])
    for (source, _), count in lines.items():
        per_file[source][0] += count > 0
        per_file[source][1] += 1
    for key, count in branches.items():
        per_file[key[0]][2] += count > 0
        per_file[key[0]][3] += 1
    print("coverage: file, lines hit/total, branches hit/total")
    for source, (lh, lt, bh, bt) in sorted(per_file.items(), key=lambda item: item[1][0] / max(item[1][1], 1)):
        print(f"  {source}: {lh}/{lt} lines, {bh}/{bt} branches")

    print(f"coverage: {len(exclusions)} exclusions in {args.exclusions}")
    print(f"coverage: lines {line_hit}/{len(lines)} = {line_pct:.1f}% (target {args.target:.0f}%)")
    print(f"coverage: branches {branch_hit}/{len(branches)} = {branch_pct:.1f}% (target {args.target:.0f}%)")
    for problem in problems:
        print(f"coverage: ERROR {problem}")
    checks = [line_pct >= args.target, branch_pct >= args.target, not problems]
    passed = sum(checks)
    print(f"coverage-code: {passed} passed, {len(checks) - passed} failed")
    return 0 if passed == len(checks) else 1


if __name__ == "__main__":
    sys.exit(main())
