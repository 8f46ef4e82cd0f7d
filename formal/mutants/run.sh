#!/usr/bin/env bash
# Prove surviving mutants equivalent to the RTL
#
# usage: run.sh [BUILD]   (default build/formal-mutants)
# Each NAME.eqy proves the mutant of its row in dv/mutants/mutants.tsv (row
# ID is the file name up to the first underscore, in upper case). The gate
# side reads a copy of the RTL file with the row applied. A failed or
# undecided proof fails the script.

set -u
cd "$(dirname "$0")/../.."
root=$(pwd)
build=${1:-build/formal-mutants}
mkdir -p "$build"
build=$(cd "$build" && pwd)
table=dv/mutants/mutants.tsv

passed=0
failed=0
for config in formal/mutants/*.eqy; do
  name=$(basename "$config" .eqy)
  id=$(tr '[:lower:]' '[:upper:]' <<<"${name%%_*}")
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  if [ -z "$row" ]; then
    echo "[mutant-proof] FAIL $name: no row $id in the mutant table"
    failed=$((failed + 1))
    continue
  fi
  IFS=$'\t' read -r _ _ file line _ _ old new _ <<<"$row"

  # Apply the row to a copy of its file
  gate=$build/$name/gate
  rm -rf "$build/$name"
  mkdir -p "$gate/$(dirname "$file")"
  cp "$file" "$gate/$file"
  if ! python3 dv/mutants/apply.py "$gate/$file" "$line" "$old" "$new"; then
    echo "[mutant-proof] FAIL $name: the line of $id is gone"
    failed=$((failed + 1))
    continue
  fi

  # Run the proof with both sides' paths filled in
  sed "s#@ROOT@#$root#g; s#@GATE@#$gate#g" "$config" >"$build/$name/$name.eqy"
  echo "[mutant-proof] $name: proving $id ($file:$line)"
  (cd "$build/$name" && timeout 1800 eqy -f "$name.eqy" -d run >log.txt 2>&1)
  status=$?
  if [ "$status" -eq 0 ] && grep -q "DONE (PASS" "$build/$name/log.txt" &&
    ! grep -q "Failed to prove" "$build/$name/log.txt"; then
    echo "[mutant-proof] PASS $name: equivalent"
    passed=$((passed + 1))
  else
    grep -E "Failed to prove|DONE" "$build/$name/log.txt" | tail -n 6
    echo "[mutant-proof] FAIL $name: not proved (exit status $status)"
    failed=$((failed + 1))
  fi
done

echo "[mutant-proof] $passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
