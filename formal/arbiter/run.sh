#!/bin/sh
# Prove the arbiter wait bound: unbounded PDR at four warps, BMC to depth 64 at two
set -e
cd "$(dirname "$0")"
out=${BUILD:-../../build/formal/arbiter}
mkdir -p "$out"
for task in bmc prove; do
  echo "[formal] arbiter $task"
  rm -rf "$out/$task"
  TMPDIR=/tmp sby -f arbiter.sby -d "$out/$task" "$task" > "$out/$task.log" 2>&1 || true
  if ! grep -q "DONE (PASS, rc=0)" "$out/$task.log"; then
    tail -5 "$out/$task.log"
    echo "[formal] arbiter $task FAIL"
    exit 1
  fi
  grep "summary: engine" "$out/$task.log" | head -1
done
echo "[formal] arbiter PASS"
