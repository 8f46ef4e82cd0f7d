#!/usr/bin/env python3
# Layout sign-off check

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


def fail(block, reason):
    print(f"FAIL {block}: {reason}")
    sys.exit(1)


def main():
    if len(sys.argv) != 4:
        print("usage: check_layout.py BLOCK ROUTE_LOG SIGNOFF_LOG", file=sys.stderr)
        sys.exit(2)
    block, route_log, signoff_log = sys.argv[1], Path(sys.argv[2]), Path(sys.argv[3])

    # Take the last violation count of detailed routing
    if not route_log.is_file():
        fail(block, f"no route log {route_log}")
    counts = re.findall(r"Number of violations = (\d+)", route_log.read_text(errors="replace"))
    if not counts:
        fail(block, "route log holds no violation count")
    violations = int(counts[-1])

    # Take the unrouted count and the slack of each corner and check
    if not signoff_log.is_file():
        fail(block, f"no sign-off log {signoff_log}")
    unrouted = None
    slack = {}
    for line in signoff_log.read_text(errors="replace").splitlines():
        words = line.split()
        if not words or words[0] != "signoff":
            continue
        if len(words) == 3 and words[1] == "unrouted_nets" and words[2].isdigit():
            unrouted = int(words[2])
        elif len(words) == 4 and words[1] in CORNERS and words[2] in CHECKS:
            try:
                slack[(words[1], words[2])] = float(words[3])
            except ValueError:
                fail(block, f"unparsed sign-off line: {line}")
        else:
            fail(block, f"unparsed sign-off line: {line}")
    if unrouted is None:
        fail(block, "sign-off log holds no unrouted-net count")
    missing = [f"{c} {k}" for c in CORNERS for k in CHECKS if (c, k) not in slack]
    if missing:
        fail(block, "sign-off log holds no slack for " + ", ".join(missing))

    # Print one line and fail on any miss
    ok = unrouted == 0 and violations == 0 and all(v >= 0 for v in slack.values())
    figures = ", ".join(f"{c} {k} {slack[(c, k)]:.0f} ps" for c in CORNERS for k in CHECKS)
    print(f"{'PASS' if ok else 'FAIL'} {block}: unrouted {unrouted}, router violations {violations}, {figures}")
    sys.exit(0 if ok else 1)


if __name__ == "__main__":
    main()
