#!/bin/sh
# Prove one module's properties with the harness and sby file of its folder
#
# Usage: formal/prove.sh NAME RTL FAULT_DEPTH [--fault]
# NAME is the folder under formal/, RTL the module's file. With --fault the
# proof runs on a copy of the module with the planted fault of NAME/fault.sed,
# searched for by bounded model checking to FAULT_DEPTH, and passes only if
# the proof fails.

set -eu

name=$1
rtl=$2
fault_depth=$3
shift 3

here=$(cd "$(dirname "$0")/$name" && pwd)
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
    echo "prove.sh: FAIL (fault.sed changed nothing)"
    exit 1
  fi
  sed -i "s#^$root/$rtl\$#$work/$(basename $rtl)#" "$work/$name.sby"
  if [ -n "${fault_depth:-}" ]; then
    sed -i "s/^mode prove/mode bmc/; s/^depth .*/depth $fault_depth/" "$work/$name.sby"
  fi
fi

echo "prove.sh: proving $name in $work/proof"
start=$(date +%s)
TMPDIR=/tmp sby -f "$work/$name.sby" -d "$work/proof" >"$work/proof.log" 2>&1 || true
grep "summary:\|DONE" "$work/proof.log" | tail -n 6
echo "prove.sh: $(($(date +%s) - start)) s"

# Only a complete proof passes, and a planted fault must be caught
if grep -q "DONE (PASS, rc=0)" "$work/proof.log"; then
  [ $fault = 0 ] && echo "prove.sh: PASS" && exit 0
  echo "prove.sh: FAIL (planted fault not caught)"
  exit 1
fi
if [ $fault = 1 ] && grep -q "DONE (FAIL, rc=2)" "$work/proof.log"; then
  echo "prove.sh: PASS (planted fault caught)"
  exit 0
fi
tail -n 20 "$work/proof.log"
echo "prove.sh: FAIL"
exit 1
