#!/bin/sh
# Prove the load-store share rule's wait bound: unbounded PDR, and BMC to depth 50
set -e
cd "$(dirname "$0")"
out=${BUILD:-../../build/formal/share}
mkdir -p "$out"
for task in bmc prove; do
  echo "[formal] share $task"
  rm -rf "$out/$task"
  TMPDIR=/tmp sby -f share.sby -d "$out/$task" "$task" > "$out/$task.log" 2>&1 || true
  if ! grep -q "DONE (PASS, rc=0)" "$out/$task.log"; then
    tail -5 "$out/$task.log"
    echo "[formal] share $task FAIL"
    exit 1
  fi
  grep "summary: engine" "$out/$task.log" | head -1
done
echo "[formal] share PASS"
