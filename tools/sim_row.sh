#!/usr/bin/env bash
# Recorder of a test's simulator call
#
# usage: as the test runner (RUN), sim_row.sh NAME LOGDIR COMMAND...
#        as the simulator (SIM), sim_row.sh --sim ARGUMENT...
# The runner runs COMMAND with its output in SIM_ROW_DIR/NAME.record.log and
# its exit status in NAME.record. The simulator writes its arguments to
# SIM_ROW_DIR/NAME.args, one a line, and runs nothing.

set -u
if [ "${1:-}" = --sim ]; then
  shift
  [ -n "${SIM_ROW_FILE:-}" ] || { echo "sim_row.sh: called outside a recording" >&2; exit 1; }
  if [ -e "$SIM_ROW_FILE" ]; then
    echo "sim_row.sh: a second simulator call, which a batch row cannot hold" >&2
    exit 1
  fi
  printf '%s\n' "$@" >"$SIM_ROW_FILE"
  exit 0
fi

name=$1
shift 2
[ -n "${SIM_ROW_DIR:-}" ] || { echo "sim_row.sh: SIM_ROW_DIR is not set" >&2; exit 1; }
export SIM_ROW_FILE=$SIM_ROW_DIR/$name.args
rm -f "$SIM_ROW_FILE"
"$@" >"$SIM_ROW_DIR/$name.record.log" 2>&1
echo $? >"$SIM_ROW_DIR/$name.record"
exit 0
