#!/bin/sh
# Prove the arbiter wait bound
#
# Usage: formal/arbiter/run.sh [--fault]
# With --fault the proof runs on a copy of the arbiter with the planted
# fault of fault.sed, and passes only if the proof fails.

set -eu

name=arbiter
rtl=rtl/arbiter/ceu_arbiter.v

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
work=${FORMAL_DIR:-$root/build/formal}/$name
fault=0
[ "${1:-}" = --fault ] && fault=1 && work=$work-fault

rm -rf "$work"
mkdir -p "$work"
sed "s#\.\./\.\./#$root/#; s#^\([a-z_]*\.sv\)\$#$here/\1#" "$here/$name.sby" >"$work/$name.sby"

# Plant the fault in a copy of the module
if [ $fault = 1 ]; then
  sed -f "$here/fault.sed" "$root/$rtl" >"$work/$(basename $rtl)"
  if cmp -s "$root/$rtl" "$work/$(basename $rtl)"; then
    echo "run.sh: FAIL (fault.sed changed nothing)"
    exit 1
  fi
  sed -i "s#^$root/$rtl\$#$work/$(basename $rtl)#" "$work/$name.sby"
  if [ -n "${fault_depth:-}" ]; then
    sed -i "s/^mode prove/mode bmc/; s/^depth .*/depth $fault_depth/" "$work/$name.sby"
  fi
fi

echo "run.sh: proving $name in $work/proof"
start=$(date +%s)
TMPDIR=/tmp sby -f "$work/$name.sby" -d "$work/proof" >"$work/proof.log" 2>&1 || true
grep "summary:\|DONE" "$work/proof.log" | tail -n 6
echo "run.sh: $(($(date +%s) - start)) s"

# Only a complete proof passes, and a planted fault must be caught
if grep -q "DONE (PASS, rc=0)" "$work/proof.log"; then
  [ $fault = 0 ] && echo "run.sh: PASS" && exit 0
  echo "run.sh: FAIL (planted fault not caught)"
  exit 1
fi
if [ $fault = 1 ] && grep -q "DONE (FAIL, rc=2)" "$work/proof.log"; then
  echo "run.sh: PASS (planted fault caught)"
  exit 0
fi
tail -n 20 "$work/proof.log"
echo "run.sh: FAIL"
exit 1
