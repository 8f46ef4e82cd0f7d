#!/bin/sh
# Prove that the save stream writes its image once and stops in time, and
# that the engine lets a killed context go within a bound
#
# Usage: formal/ctxsave/run.sh [--fault]
# With --fault only the save stream proof runs, on a copy of the stream with
# the planted fault of fault.sed, and passes only if the proof fails.

set -eu

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)

# Prove one sby file of this folder
prove() {
  name=$1
  work=${FORMAL_DIR:-$root/build/formal}/ctxsave-$name
  rm -rf "$work"
  mkdir -p "$work"
  sed "s#\.\./\.\./#$root/#; s#^\([a-z_]*\.sv\)\$#$here/\1#" "$here/$name.sby" >"$work/$name.sby"
  echo "run.sh: proving $name in $work/proof"
  start=$(date +%s)
  TMPDIR=/tmp sby -f "$work/$name.sby" -d "$work/proof" >"$work/proof.log" 2>&1 || true
  grep "summary:\|DONE" "$work/proof.log" | tail -n 6
  echo "run.sh: $name took $(($(date +%s) - start)) s"
  log=$work/proof.log
}

if [ "${1:-}" = --fault ]; then
  # Plant the fault in a copy of the save stream and search it by BMC
  copy=${FORMAL_DIR:-$root/build/formal}/ctxsave-fault-rtl
  rm -rf "$copy"
  mkdir -p "$copy"
  sed -f "$here/fault.sed" "$root/rtl/ctxsave/ceu_ctxsave_save.v" >"$copy/ceu_ctxsave_save.v"
  if cmp -s "$root/rtl/ctxsave/ceu_ctxsave_save.v" "$copy/ceu_ctxsave_save.v"; then
    echo "run.sh: FAIL (fault.sed changed nothing)"
    exit 1
  fi
  work=${FORMAL_DIR:-$root/build/formal}/ctxsave-fault
  rm -rf "$work"
  mkdir -p "$work"
  sed "s/^mode prove/mode bmc/; s/^depth .*/depth 20/; s#\.\./\.\./rtl/ctxsave/ceu_ctxsave_save.v#$copy/ceu_ctxsave_save.v#; s#\.\./\.\./#$root/#; s#^\([a-z_]*\.sv\)\$#$here/\1#" \
    "$here/ctxsave.sby" >"$work/fault.sby"
  echo "run.sh: searching the planted fault in $work/proof"
  start=$(date +%s)
  TMPDIR=/tmp sby -f "$work/fault.sby" -d "$work/proof" >"$work/proof.log" 2>&1 || true
  grep "summary:\|DONE" "$work/proof.log" | tail -n 6
  echo "run.sh: $(($(date +%s) - start)) s"
  if grep -q "DONE (FAIL, rc=2)" "$work/proof.log"; then
    echo "run.sh: PASS (planted fault caught)"
    exit 0
  fi
  echo "run.sh: FAIL (planted fault not caught)"
  exit 1
fi

# Both proofs must be complete
status=0
for name in ctxsave engine; do
  prove $name
  if ! grep -q "DONE (PASS, rc=0)" "$log"; then
    tail -n 20 "$log"
    echo "run.sh: $name FAIL"
    status=1
  fi
done
[ $status = 0 ] && echo "run.sh: PASS" || echo "run.sh: FAIL"
exit $status
