#!/usr/bin/env bash
# Apply each enabled mutant to a copy of the tree and run its catching test
#
# usage: run.sh RESULTS
# Rows of mutants.tsv whose unit is listed in enabled.txt are run. A mutant is
# killed when its test fails, its own checks or the testbench's cycle
# watchdog included. A build error or a wall-clock time-out is no kill. A
# survivor listed in waived.txt, with its reason, is reported as waived, and
# a row with an equivalence proof in formal/mutants/ as proved: that proof
# runs under make formal-mutants.

set -u
root=$(git rev-parse --show-toplevel)
table=$root/dv/mutants/mutants.tsv
enabled=$root/dv/mutants/enabled.txt
waived=$root/dv/mutants/waived.txt
results=$1
work=$root/build/mutants
mkdir -p "$work"
: >"$results"

# Run a test on a copy of the tree and print its verdict
verdict_of() {
  local copy=$1 test=$2
  make -C "$copy" --no-print-directory test-one TEST="$test" >"$copy.log" 2>&1
  awk '{print $1}' "$copy/build/logs/results.txt" 2>/dev/null | tail -n 1
}

# Copy the tracked and new files of the tree
copy_tree() {
  rm -rf "$1"
  mkdir -p "$1"
  (cd "$root" && git ls-files -z --cached --others --exclude-standard | \
    xargs -0 cp --parents -t "$1")
}

# At most two survivors may be waived, each with a reason
if [ "$(grep -c '^M' "$waived")" -gt 2 ]; then
  echo "TOOMANY waived more than two mutants"
  echo "TOOMANY waived more than two mutants" >>"$results"
  exit 0
fi

declare -A baseline
while IFS=$'\t' read -r id unit file line class operator old new test; do
  case "$id" in "#"*|"") continue ;; esac
  grep -qx "$unit" "$enabled" || continue

  # A row proved equivalent is checked by its proof, not by a test
  proof=$root/formal/mutants/$(tr '[:upper:]' '[:lower:]' <<<"$id")_$unit.eqy
  if [ -f "$proof" ]; then
    echo "PROVED $id $unit formal/mutants/$(basename "$proof")" | tee -a "$results"
    continue
  fi

  # Check once that the test passes without a fault
  if [ -z "${baseline[$test]:-}" ]; then
    copy_tree "$work/baseline"
    baseline[$test]=$(verdict_of "$work/baseline" "$test")
    echo "[mutant] baseline $test: ${baseline[$test]:-no result}"
    rm -rf "$work/baseline"
  fi
  if [ "${baseline[$test]}" != PASS ]; then
    echo "NOBASE $id $unit $test" | tee -a "$results"
    continue
  fi

  echo "[mutant] $id $unit $file:$line ($operator) against $test"
  copy=$work/$id
  copy_tree "$copy"

  # Apply the one-line fault, or report the row as stale
  if ! python3 "$root/dv/mutants/apply.py" "$copy/$file" "$line" "$old" "$new"; then
    echo "STALE $id $unit line changed" | tee -a "$results"
    continue
  fi

  # A fault that stops the design from building is no kill
  if ! make -C "$copy" --no-print-directory build-check TEST="$test" >"$copy.build.log" 2>&1; then
    echo "NOBUILD $id $unit $test" | tee -a "$results"
    rm -rf "$copy"
    continue
  fi
  verdict=$(verdict_of "$copy" "$test")
  reason=$(tail -n 1 "$copy/build/logs/results.txt" 2>/dev/null)
  if grep -q "timed out" <<<"$reason"; then
    echo "TIMEOUT $id $unit $test" | tee -a "$results"
  elif [ "$verdict" = FAIL ] || [ "$verdict" = XFAIL ]; then
    echo "KILLED $id $unit $test" | tee -a "$results"
  elif grep -q "^$id " "$waived"; then
    echo "WAIVED $id $unit $test" | tee -a "$results"
  else
    echo "SURVIVED $id $unit $test" | tee -a "$results"
  fi
  rm -rf "$copy"
done <"$table"
