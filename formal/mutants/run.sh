#!/usr/bin/env bash
# Prove surviving mutants equivalent to the RTL
#
# usage: run.sh [BUILD]   (default build/formal-mutants)
# Each mNN_UNIT.eqy or mNN_UNIT.sby proves the mutant of its row in
# dv/mutants/mutants.tsv (row ID is the file name up to the first underscore,
# in upper case). The gate side reads a copy of rtl/ with the row applied.
# For a SymbiYosys miter every ceu_ module of that copy is renamed mut_, so
# that the miter can hold both sides. A failed or undecided proof fails the
# script. MUTANT_JOBS proofs run at once (default 2), and an eqy proof runs
# MUTANT_JOBS partitions at a time. MUTANT_PROOFS, a list of names, runs only those.

set -u
cd "$(dirname "$0")/../.."
root=$(pwd)
build=${1:-build/formal-mutants}
jobs=${MUTANT_JOBS:-2}
mkdir -p "$build"
build=$(cd "$build" && pwd)
table=dv/mutants/mutants.tsv

# Prove one row and leave its verdict in NAME.verdict
prove() {
  local config=$1 kind=$2 name=$3 file=$4 line=$5 old=$6 new=$7 id=$8
  local gate=$build/$name/gate status proved start elapsed

  # Apply the row to a copy of the RTL
  rm -rf "$build/$name"
  mkdir -p "$gate"
  cp -r rtl "$gate/rtl"
  if ! python3 dv/mutants/apply.py "$gate/$file" "$line" "$old" "$new"; then
    echo "[mutant-proof] FAIL $name: the line of $id is gone" | tee "$build/$name.verdict"
    return
  fi

  # Rename the copy's modules for a miter, leaving include lines alone
  if [ "$kind" = sby ]; then
    find "$gate/rtl" -name '*.v' -exec sed -i -E '/`include/! s/\bceu_([a-z0-9_]+)/mut_\1/g' {} +
  fi

  # Run the proof with both sides' paths filled in
  sed "s#@ROOT@#$root#g; s#@GATE@#$gate#g" "$config" >"$build/$name/$name.$kind"
  echo "[mutant-proof] $name: proving $id ($file:$line)"
  start=$(date +%s)
  if [ "$kind" = eqy ]; then
    (cd "$build/$name" && timeout 1800 eqy -j "$jobs" -f "$name.eqy" -d run >log.txt 2>&1)
    status=$?
    grep -q "DONE (PASS" "$build/$name/log.txt" && ! grep -q "Failed to prove" "$build/$name/log.txt"
    proved=$?
  else
    (cd "$build/$name" && timeout 1800 sby -f "$name.sby" -d run >log.txt 2>&1)
    status=$?
    # k-induction reports a successful proof, PDR only that it passed
    grep -q "DONE (PASS, rc=0)" "$build/$name/log.txt" &&
      grep -qE "successful proof|engine_[0-9]+ \(abc pdr\) returned PASS" "$build/$name/log.txt"
    proved=$?
  fi
  elapsed=$(($(date +%s) - start))
  if [ "$status" -eq 0 ] && [ "$proved" -eq 0 ]; then
    echo "[mutant-proof] PASS $name: equivalent (${elapsed}s)" | tee "$build/$name.verdict"
  else
    grep -E "Failed to prove|failed assertion|summary|DONE" "$build/$name/log.txt" | tail -n 6
    echo "[mutant-proof] FAIL $name: not proved (exit status $status, ${elapsed}s)" | tee "$build/$name.verdict"
  fi
}

# Start the proofs, MUTANT_JOBS at a time. The miters take longest, so they
# start first and the short eqy proofs fill in behind them.
names=()
for config in formal/mutants/m[0-9]*_*.sby formal/mutants/m[0-9]*_*.eqy; do
  [ -f "$config" ] || continue
  kind=${config##*.}
  name=$(basename "$config" ".$kind")
  if [ -n "${MUTANT_PROOFS:-}" ] && ! grep -qw "$name" <<<"$MUTANT_PROOFS"; then
    continue
  fi
  names+=("$name")
  rm -f "$build/$name.verdict"
  id=$(tr '[:lower:]' '[:upper:]' <<<"${name%%_*}")
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  if [ -z "$row" ]; then
    echo "[mutant-proof] FAIL $name: no row $id in the mutant table" | tee "$build/$name.verdict"
    continue
  fi
  IFS=$'\t' read -r _ _ file line _ _ old new _ <<<"$row"
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  prove "$config" "$kind" "$name" "$file" "$line" "$old" "$new" "$id" &
done
wait

# Count the verdicts; a proof that left none failed
passed=0
failed=0
for name in "${names[@]}"; do
  if grep -q "PASS $name:" "$build/$name.verdict" 2>/dev/null; then
    passed=$((passed + 1))
  else
    [ -f "$build/$name.verdict" ] || echo "[mutant-proof] FAIL $name: no verdict"
    failed=$((failed + 1))
  fi
done

echo "[mutant-proof] $passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
