#!/bin/sh
# Compaction proof: bijection, counts, rank rule and exact inverse for all masks
#
# Usage: formal/compact/run.sh
# The work folder is COMPACT_FORMAL_DIR (default build/compute/formal/compact).

set -eu

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
work=${COMPACT_FORMAL_DIR:-$root/build/formal/compact}

mkdir -p "$(dirname "$work")"
cd "$here"
echo "run.sh: proving compact.sby in $work"
if ! sby -f compact.sby -d "$work" > "$work.log" 2>&1; then
  tail -20 "$work.log"
  echo "run.sh: FAIL"
  exit 1
fi
grep "summary:\|DONE" "$work.log" | tail -6

# Only a full proof passes
if ! grep -q "DONE (PASS, rc=0)" "$work.log" || ! grep -q "successful proof" "$work.log"; then
  echo "run.sh: FAIL (no complete proof)"
  exit 1
fi
echo "run.sh: PASS"
