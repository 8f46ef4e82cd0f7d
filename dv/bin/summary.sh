#!/usr/bin/env bash
# Print the closing count of a results file and fail on any failure
#
# usage: summary.sh RESULTS [CHECK...]
# Each named check that left no line in RESULTS is counted as failed.

results=$1
shift
mkdir -p "$(dirname "$results")"
touch "$results"
for check in "$@"; do
  grep -q "^[A-Z]* $check " "$results" || echo "FAIL $check no result" >>"$results"
done
if [ ! -s "$results" ]; then
  echo "no test results in $results"
  echo "0 passed, 1 failed"
  exit 1
fi
pass=$(grep -c '^PASS ' "$results")
xfail=$(grep -c '^XFAIL ' "$results")
fail=$(grep -c '^FAIL ' "$results")
echo "expected failures (listed in doc/known_issues.rst): $xfail"
grep '^XFAIL ' "$results" | sed 's/^/  /'
grep '^FAIL ' "$results" | sed 's/^/  /'
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
