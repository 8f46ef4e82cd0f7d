#!/usr/bin/env bash
# Apply each enabled mutant to a copy of the tree and run its catching test
#
# usage: run.sh RESULTS
# Rows of mutants.tsv whose unit is listed in enabled.txt are run. A mutant is
# killed when its test fails, its own checks or the testbench's cycle
# watchdog included. A build error or a wall-clock time-out is no kill.

set -u
root=$(git rev-parse --show-toplevel)
table=$root/dv/mutants/mutants.tsv
enabled=$root/dv/mutants/enabled.txt
results=$1
work=$root/build/mutants
mkdir -p "$work"
: >"$results"

while IFS=$'\t' read -r id unit file line class operator old new test; do
  case "$id" in "#"*|"") continue ;; esac
  grep -qx "$unit" "$enabled" || continue

  echo "[mutant] $id $unit $file:$line ($operator) against $test"
  copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  (cd "$root" && git ls-files -z --cached --others --exclude-standard | \
    xargs -0 cp --parents -t "$copy")

  # Apply the one-line fault, or report the row as stale
  if ! python3 "$root/dv/mutants/apply.py" "$copy/$file" "$line" "$old" "$new"; then
    echo "STALE $id $unit line changed" | tee -a "$results"
    continue
  fi

  make -C "$copy" --no-print-directory test-one TEST="$test" >"$copy.log" 2>&1
  verdict=$(awk '{print $1}' "$copy/build/logs/results.txt" 2>/dev/null | tail -n 1)
  reason=$(grep -h "^$verdict " "$copy/build/logs/results.txt" 2>/dev/null | tail -n 1)
  if grep -q "compile error\|build error" "$copy.log" && [ "$verdict" != PASS ]; then
    echo "NOBUILD $id $unit $test" | tee -a "$results"
  elif grep -q "timed out" <<<"$reason"; then
    echo "TIMEOUT $id $unit $test" | tee -a "$results"
  elif [ "$verdict" = FAIL ] || [ "$verdict" = XFAIL ]; then
    echo "KILLED $id $unit $test" | tee -a "$results"
  else
    echo "SURVIVED $id $unit $test" | tee -a "$results"
  fi
  rm -rf "$copy"
done <"$table"
