#!/usr/bin/env python3
"""Fail on any empty covergroup bin, and on cover points missing from the plan or the data."""

import argparse
import re
import sys
from collections import defaultdict

POINT = re.compile(r"^C '(.*)' (\d+)$")
PLAN_NAME = re.compile(r"``(cg_[a-z0-9_]+)\.([a-z0-9_]+)``")
LIMIT = 100_000_000


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data", help="merged coverage data")
    parser.add_argument("--plan", required=True, help="test plan that names every cover point")
    args = parser.parse_args()

    bins = defaultdict(int)
    unparsed = 0
    with open(args.data, encoding="latin-1") as handle:
        for raw in handle:
            if raw.startswith("#"):
                continue
            match = POINT.match(raw.rstrip("\n"))
            if not match:
                unparsed += 1
                continue
            fields = dict(item.partition("\002")[::2] for item in match.group(1).split("\001")[1:])
            if fields.get("t") != "covergroup":
                continue
            bins[fields["h"]] += int(match.group(2))

    with open(args.plan) as handle:
        planned = set(PLAN_NAME.findall(handle.read()))
    recorded = {tuple(name.split(".")[:2]) for name in bins}

    problems = []
    if unparsed:
        problems.append(f"{unparsed} lines of {args.data} not parsed")
    if not bins:
        problems.append(f"no covergroup bins in {args.data}")
    for group, point in sorted(planned - recorded):
        problems.append(f"{group}.{point} is in the plan but has no bins in the data")
    for group, point in sorted(recorded - planned):
        problems.append(f"{group}.{point} has bins but is not in the plan")

    # No run is long enough to reach this count, so a larger one is corrupt data
    for name, count in sorted(bins.items()):
        if count > LIMIT:
            problems.append(f"{name} counts {count}, more than any run can reach")

    empty = sorted(name for name, count in bins.items() if count == 0)
    for name in sorted(bins):
        print(f"bins: {bins[name]:>9} {name}")
    for name in empty:
        print(f"bins: EMPTY {name}")
    for problem in problems:
        print(f"bins: ERROR {problem}")
    print(f"bins: {len(bins) - len(empty)} of {len(bins)} bins hit, {len(planned)} cover points in the plan")
    passed = len(bins) - len(empty)
    failed = len(empty) + len(problems)
    print(f"coverage-bins: {passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
