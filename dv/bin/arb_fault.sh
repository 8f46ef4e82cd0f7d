#!/usr/bin/env bash
# Run one top-level test against a copy of the design whose arbiters rank the contexts from the one after the holder
#
# usage: dv/bin/arb_fault.sh [TEST]   (default drr)
# The test must fail on the holder assertion of the arbiter checker; the
# script exits 0 only when it does.

set -u
root="$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)"
copy="$root/build/arb_fault_copy"
test=${1:-drr}
check=a_holder_granted

# Copy the design and apply the fault to the copy only
echo "arb_fault: copying the design to $copy"
rm -rf "$copy"
mkdir -p "$copy"
cp -r "$root/rtl" "$copy/rtl"
ln -s "$root/dv" "$copy/dv"
ln -s "$root/tools" "$copy/tools"
target="$copy/rtl/arbiter/ceu_arbiter.v"
one="{{CTX_W - 1{1'b0}}, 1'b1}"
sed -i -E "s/^(\s*ahead\[c\]\[d\]\s*=)\s*distance_d < distance_c;/\1 distance_d - $one < distance_c - $one;/" "$target"
if ! grep -q -F "ahead[c][d] = distance_d - $one < distance_c - $one;" "$target"; then
  echo "arb_fault: FAIL the fault line was not found in the arbiter"
  exit 1
fi
echo "arb_fault: fault applied: $(grep -n 'ahead\[c\]\[d\] =' "$target")"

# Run the test in the copy and expect it to fail on the holder assertion
log="$copy/$test.log"
echo "arb_fault: running $test against the faulty copy"
(cd "$copy" && dv/tests/run.sh "$test") >"$log" 2>&1
status=$?

# Judge the run by its first error, which must be the holder assertion
first=$(grep -m 1 -A 1 'ERROR' "$log")
echo "arb_fault: first error: ${first:-none}"
echo "arb_fault: $(grep -c "Scope: .*\.$check\b" "$log") failures of $check in the log"
if [ "$status" -ne 0 ] && grep -q "Scope: .*\.$check\b" <<<"$first"; then
  echo "arb_fault: PASS $test fails on $check in the faulty copy (exit $status)"
  exit 0
fi
echo "arb_fault: FAIL $test did not fail first on $check (exit $status)"
exit 1
