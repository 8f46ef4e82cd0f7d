#!/usr/bin/env bash
# Apply each enabled mutant to a copy of the tree and run its catching test
#
# usage: run.sh RESULTS
# Rows of mutants.tsv whose unit is listed in enabled.txt are run,
# MUTANT_JOBS at a time (default 2), each in a copy of its own. A mutant is
# killed when its test fails, its own checks or the testbench's cycle
# watchdog included. A build error or a wall-clock time-out is no kill. A
# survivor listed in waived.txt, with its reason, is reported as waived, and
# a row with an equivalence proof in formal/mutants/ as proved: that proof
# runs under make formal-mutants. RESULTS keeps the rows in table order.
# MUTANT_ROWS, a list of row IDs, runs only those rows.

set -u
root=$(git rev-parse --show-toplevel)
table=$root/dv/mutants/mutants.tsv
enabled=$root/dv/mutants/enabled.txt
waived=$root/dv/mutants/waived.txt
results=$1
jobs=${MUTANT_JOBS:-2}
work=$root/build/mutants
rm -rf "$work"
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

# Wait until fewer than the job count are running
throttle() {
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
}

# Record one row's result line
report() {
  echo "$2" | tee "$work/$1.result"
}

# Check that a test passes without a fault
run_baseline() {
  local test=$1 copy=$work/baseline-$1
  copy_tree "$copy"
  verdict_of "$copy" "$test" >"$work/baseline-$test.verdict"
  echo "[mutant] baseline $test: $(cat "$work/baseline-$test.verdict")"
  rm -rf "$copy"
}

# Apply one row to a copy and run its test
run_row() {
  local id=$1 unit=$2 file=$3 line=$4 operator=$5 old=$6 new=$7 test=$8
  local copy=$work/$id verdict reason

  echo "[mutant] $id $unit $file:$line ($operator) against $test"
  copy_tree "$copy"

  # Apply the one-line fault, or report the row as stale
  if ! python3 "$root/dv/mutants/apply.py" "$copy/$file" "$line" "$old" "$new"; then
    report "$id" "STALE $id $unit line changed"
    rm -rf "$copy"
    return
  fi

  # A fault that stops the design from building is no kill
  if ! make -C "$copy" --no-print-directory build-check TEST="$test" >"$copy.build.log" 2>&1; then
    report "$id" "NOBUILD $id $unit $test"
    rm -rf "$copy"
    return
  fi
  verdict=$(verdict_of "$copy" "$test")
  reason=$(tail -n 1 "$copy/build/logs/results.txt" 2>/dev/null)
  if grep -q "timed out" <<<"$reason"; then
    report "$id" "TIMEOUT $id $unit $test"
  elif [ "$verdict" = FAIL ] || [ "$verdict" = XFAIL ]; then
    report "$id" "KILLED $id $unit $test"
  elif grep -q "^$id " "$waived"; then
    report "$id" "WAIVED $id $unit $test"
  else
    report "$id" "SURVIVED $id $unit $test"
  fi
  rm -rf "$copy"
}

# At most two survivors may be waived, each with a reason
if [ "$(grep -c '^M' "$waived")" -gt 2 ]; then
  echo "TOOMANY waived more than two mutants"
  echo "TOOMANY waived more than two mutants" >>"$results"
  exit 0
fi

# Read the enabled rows in table order
ids=()
declare -A row
while IFS=$'\t' read -r id unit file line class operator old new test; do
  case "$id" in "#"*|"") continue ;; esac
  grep -qx "$unit" "$enabled" || continue
  if [ -n "${MUTANT_ROWS:-}" ] && ! grep -qw "$id" <<<"$MUTANT_ROWS"; then
    continue
  fi
  ids+=("$id")
  row[$id]="$unit"$'\t'"$file"$'\t'"$line"$'\t'"$operator"$'\t'"$old"$'\t'"$new"$'\t'"$test"
done <"$table"

# Report proved rows, and collect the tests that need a baseline
declare -A need
for id in "${ids[@]}"; do
  IFS=$'\t' read -r unit file line operator old new test <<<"${row[$id]}"
  proof=$(ls "$root/formal/mutants/$(tr '[:upper:]' '[:lower:]' <<<"$id")_$unit".{eqy,sby} 2>/dev/null | head -n 1)
  if [ -n "$proof" ]; then
    report "$id" "PROVED $id $unit formal/mutants/$(basename "$proof")"
  else
    need[$test]=1
  fi
done

# Run the baselines, then the rows whose test passes without a fault
for test in "${!need[@]}"; do
  throttle
  run_baseline "$test" &
done
wait
for id in "${ids[@]}"; do
  [ -f "$work/$id.result" ] && continue
  IFS=$'\t' read -r unit file line operator old new test <<<"${row[$id]}"
  if [ "$(cat "$work/baseline-$test.verdict" 2>/dev/null)" != PASS ]; then
    report "$id" "NOBASE $id $unit $test"
    continue
  fi
  throttle
  run_row "$id" "$unit" "$file" "$line" "$operator" "$old" "$new" "$test" &
done
wait

# Gather the result lines in table order; a row with no result failed to run
for id in "${ids[@]}"; do
  if [ -f "$work/$id.result" ]; then
    cat "$work/$id.result" >>"$results"
  else
    IFS=$'\t' read -r unit _ <<<"${row[$id]}"
    echo "NORESULT $id $unit" | tee -a "$results"
  fi
done
