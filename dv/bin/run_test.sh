#!/usr/bin/env bash
# Run one test and record its outcome
#
# usage: run_test.sh NAME LOGDIR COMMAND...
# The test passes only when the command exits 0 and its log ends its checks
# with a line "N passed, 0 failed" where N is at least 1. A tool check
# (CHECK_KIND=tool, for lint and elaboration) is judged by its exit status. A test named in
# dv/known_failures.txt is run and reported, but its failure is expected.

set -u
name=$1
logdir=$2
shift 2
mkdir -p "$logdir"
log="$logdir/$name.log"
limit=${TEST_TIMEOUT:-1800}

echo "[test] $name: running"
start=$(date +%s)
timeout "$limit" "$@" >"$log" 2>&1
status=$?
# A test judged on a batch row brings the row's own time
elapsed=${TEST_ELAPSED:-$(( $(date +%s) - start ))}

summary=$(grep -E '^(.*: )?[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
passed=$(sed -E 's/^(.*: )?([0-9]+) passed, ([0-9]+) failed.*/\2/' <<<"$summary")
failed=$(sed -E 's/^(.*: )?([0-9]+) passed, ([0-9]+) failed.*/\3/' <<<"$summary")

verdict=FAIL
reason=""
if [ "${CHECK_KIND:-test}" = tool ]; then
  # A tool check is judged by its exit status alone
  if [ "$status" -eq 0 ]; then verdict=PASS; else reason="exit status $status"; fi
elif [ "$status" -eq 124 ]; then
  reason="timed out after ${limit}s"
elif [ "$status" -ne 0 ]; then
  reason="exit status $status"
elif [ -z "$summary" ]; then
  reason="no pass/fail summary in the log"
elif [ "$failed" -ne 0 ]; then
  reason="$failed checks failed"
elif [ "$passed" -lt 1 ]; then
  reason="no check ran"
else
  verdict=PASS
fi

known=$(dirname "$0")/../known_failures.txt
if [ "$verdict" = FAIL ] && grep -qx "$name" "$known" 2>/dev/null; then
  verdict=XFAIL
fi

echo "$verdict $name ${elapsed}s $reason" | tee -a "$logdir/results.txt"
[ "$verdict" = FAIL ] && tail -n 20 "$log"
exit 0
