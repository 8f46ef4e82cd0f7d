#!/usr/bin/env bash
# Run one top-level test against a copy of the design whose writeback enables every channel
#
# usage: dv/bin/rf_fault.sh [TEST]   (default smoke)
# The test must fail; the script exits 0 only when it does.

set -u
root="$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)"
copy="$root/build/fault_copy"
test=${1:-smoke}

# Copy the design and apply the fault to the copy only
echo "rf_fault: copying the design to $copy"
rm -rf "$copy"
mkdir -p "$copy"
cp -r "$root/rtl" "$copy/rtl"
ln -s "$root/dv" "$copy/dv"
ln -s "$root/tools" "$copy/tools"
target="$copy/rtl/wb/ceu_wb.v"
sed -i -E 's/^(\s*assign rf_wr_mask\s*=).*;/\1 {`CEU_CHANNELS{1'"'"'b1}};/' "$target"
if ! grep -q 'assign rf_wr_mask *= {`CEU_CHANNELS{1' "$target"; then
  echo "rf_fault: FAIL the fault line was not found in the writeback"
  exit 1
fi
echo "rf_fault: fault applied: $(grep -n 'assign rf_wr_mask' "$target")"

# Run the test in the copy and expect it to fail on the write check
log="$copy/$test.log"
echo "rf_fault: running $test against the faulty copy"
(cd "$copy" && dv/tests/run.sh "$test") >"$log" 2>&1
status=$?
grep -m 3 -E 'write to r[0-9]+ .*enables|made by no retired' "$log"
if [ "$status" -ne 0 ] && grep -q -E 'write to r[0-9]+ .*enables' "$log"; then
  echo "rf_fault: PASS $test fails on the faulty copy (exit $status)"
  exit 0
fi
echo "rf_fault: FAIL $test did not fail on the register-file write check (exit $status)"
exit 1
