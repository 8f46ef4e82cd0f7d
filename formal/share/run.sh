#!/bin/sh
# Prove the load-store share rule's wait bound
#
# Usage: formal/share/run.sh [--fault]
# BMC to depth 50 runs first, then the unbounded proof by PDR, and both must
# pass. With --fault, BMC runs on a copy of the share unit with the planted
# fault of fault.sed and without the lemmas, and passes only if it breaks the
# bound.

set -eu

rtl=rtl/arbiter/ceu_arbiter_share.v
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
work=${FORMAL_DIR:-$root/build/formal}/share
fault=0
[ "${1:-}" = --fault ] && fault=1 && work=$work-fault

rm -rf "$work"
mkdir -p "$work"
sed "s#\.\./\.\./#$root/#; s#^\([a-z_]*\.sv\)\$#$here/\1#" "$here/share.sby" >"$work/share.sby"
tasks="bmc prove"

# Plant the fault in a copy of the unit
if [ $fault = 1 ]; then
  sed -f "$here/fault.sed" "$root/$rtl" >"$work/$(basename $rtl)"
  if cmp -s "$root/$rtl" "$work/$(basename $rtl)"; then
    echo "[formal] share FAIL (fault.sed changed nothing)"
    exit 1
  fi
  sed -i "s#^$root/$rtl\$#$work/$(basename $rtl)#; s#^read_slang #read_slang -D SHARE_NO_LEMMAS #" "$work/share.sby"
  tasks=bmc
fi

for task in $tasks; do
  echo "[formal] share $task"
  start=$(date +%s)
  TMPDIR=/tmp sby -f "$work/share.sby" -d "$work/$task" "$task" >"$work/$task.log" 2>&1 || true
  grep "summary:\|DONE" "$work/$task.log" | tail -n 6
  echo "[formal] share $task: $(($(date +%s) - start)) s"

  # Only a complete proof passes, and a planted fault must be caught
  if [ $fault = 1 ]; then
    if grep -q "DONE (FAIL, rc=2)" "$work/$task.log"; then
      echo "[formal] share PASS (planted fault caught)"
      exit 0
    fi
    tail -n 20 "$work/$task.log"
    echo "[formal] share FAIL (planted fault not caught)"
    exit 1
  fi
  if ! grep -q "DONE (PASS, rc=0)" "$work/$task.log"; then
    tail -n 20 "$work/$task.log"
    echo "[formal] share $task FAIL"
    exit 1
  fi
done
echo "[formal] share PASS"
