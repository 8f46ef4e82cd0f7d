#!/usr/bin/env bash
# Batch of tests on one simulator build
#
# usage: sim_batch.sh DIR LOGDIR RUNNER TIMEOUT "TEST..." BUILD-ARGUMENT...
#        sim_batch.sh --replay DIR TEST
# DIR holds each test's recorded call (sim_row.sh). A call whose arguments,
# less its plusargs and seed, are not BUILD-ARGUMENT in the same order cannot
# run on this build, and its test fails. The others run as rows of one batch
# ($SIM_BATCH) that compiles once, with TIMEOUT seconds a row. Each test is
# then judged by RUNNER (dv/bin/run_test.sh) on its row's output and exit
# status, which --replay gives back.

set -u

# Print the exit status that a row's record stands for
row_status() {
  local record
  record=$(awk -v row="$2" '$1 == row { $1 = ""; print substr($0, 2) }' "$1/out/records.txt" 2>/dev/null)
  case "$record" in
    "V EXIT status="*) echo "${record#V EXIT status=}" ;;
    *timeout*) echo 124 ;;
    *) echo "sim_batch.sh: row $2 ended as '${record:-no record}'" >&2; echo 1 ;;
  esac
}

if [ "${1:-}" = --replay ]; then
  dir=$2
  name=$3
  state=$(cat "$dir/$name.state" 2>/dev/null || echo missing)
  case "$state" in
    row\ *)
      row=${state#row }
      cat "$dir/out/rows/$row/stdout" "$dir/out/rows/$row/stderr" 2>/dev/null
      [ -f "$dir/out/records.txt" ] || { echo "sim_batch.sh: the batch left no records, see $dir/batch.log"; exit 1; }
      exit "$(row_status "$dir" "$row")"
      ;;
    *)
      cat "$dir/$name.record.log" 2>/dev/null
      echo "sim_batch.sh: $name did not run: $state"
      exit 1
      ;;
  esac
fi

dir=$1
logdir=$2
runner=$3
limit=$4
read -r -a tests <<<"$5"
shift 5
build=("$@")
: "${SIM_BATCH:?sim_batch.sh: SIM_BATCH is not set}"

# Split each recorded call into the build's part and the row's part
: >"$dir/lanes"
rows=0
for name in "${tests[@]}"; do
  args=()
  [ -f "$dir/$name.args" ] && mapfile -t args <"$dir/$name.args"
  # The command's own verdict after the call judges no run, so only the call counts
  if [ "${#args[@]}" -eq 0 ]; then
    record=$(cat "$dir/$name.record" 2>/dev/null || echo none)
    echo "no simulator call was recorded (the test's command exited with $record)" >"$dir/$name.state"
    continue
  fi
  compile=()
  row=()
  i=0
  while [ "$i" -lt "${#args[@]}" ]; do
    word=${args[$i]}
    case "$word" in
      --seed | -seed)
        row+=("$word" "${args[$((i + 1))]:-}")
        i=$((i + 2))
        continue
        ;;
      +incdir+* | +define+* | +libext+* | +timescale+* | +*ext+* | +neg_tchk | +nospecify | \
        +notimingchecks | +no_notifier | +vcd_arrays)
        compile+=("$word")
        ;;
      +*) row+=("$word") ;;
      *) compile+=("$word") ;;
    esac
    i=$((i + 1))
  done
  if [ "${compile[*]}" != "${build[*]}" ]; then
    echo "its call (${compile[*]}) is not the batch build (${build[*]})" >"$dir/$name.state"
    continue
  fi
  echo "${row[*]}" >>"$dir/lanes"
  echo "row $rows" >"$dir/$name.state"
  rows=$((rows + 1))
done

# Compile once and run every row
if [ "$rows" -gt 0 ]; then
  echo "[batch] $(basename "$dir"): $rows tests on one build"
  # shellcheck disable=SC2086
  $SIM_BATCH "${build[@]}" --lanes "$dir/lanes" --out "$dir/out" -j 1 --timeout "$limit" \
    >"$dir/batch.log" 2>&1
  tail -n 1 "$dir/batch.log"
fi

# Judge every test on its row
for name in "${tests[@]}"; do
  elapsed=0
  state=$(cat "$dir/$name.state")
  if [ "${state%% *}" = row ]; then
    row=${state#row }
    if [ -f "$dir/out/rows/$row/stdout" ]; then
      elapsed=$(( $(stat -c %Y "$dir/out/rows/$row/stdout") - $(stat -c %Y "$dir/out/rows/$row") ))
    fi
  fi
  TEST_TIMEOUT=$limit TEST_ELAPSED=$elapsed "$runner" "$name" "$logdir" "$0" --replay "$dir" "$name"
done
exit 0
