#!/usr/bin/env bash
# Build the testbench with coverage and run the coverage tests
#
# usage: dv/cov/run.sh [BUILD_DIR]
# Builds each variant once with line, branch and covergroup coverage, runs every test of the
# lists below on that binary, and merges the data into BUILD_DIR/merged.dat. The log ends with
# "coverage-tests: N passed, M failed".

set -u
cd "$(dirname "$0")/../.."
build=${1:-build/cov}
jobs=${COV_JOBS:-2}
mkdir -p "$build/dat" "$build/logs"
rm -f "$build"/dat/*.dat "$build/merged.dat"

# Tests on each variant: a top-level test with any plusargs appended (NAME+ARG=VALUE), case:NAME
# for a program in dv/tests/cases, or dir:NAME:SEED for a directed test. The longest runs come
# first in each list.
tests_g=(
  dir:preempt-kill-wait:preempt_kill_wait_a
  dir:preempt-kill-stop:preempt_kill_stop_a dir:preempt-kill-saved:preempt_kill_saved_a
  dir:preempt-kill-quiesce:preempt_kill_quiesce_a dir:preempt-kill-write:preempt_kill_write_a
  dir:preempt-kill-stream:preempt_kill_stream_a dir:preempt-fault-race:preempt_fault_race_a
  dir:preempt-open-wg:preempt_open_wg_a dir:preempt-exited:preempt_exited_a
  dir:preempt-barrier:preempt_barrier_a
  dir:apb-traffic:apb_rules_a rand-arith rand-ctrl reset mem-random-1
  smoke corner faults dispatch apb
  mem-review-1 mem-review-4 mem-r3 mem-r4 mem-r5 mem-r10 mem-kill-slm mem-isolation
  mem-backpressure mem-reset mem-errors
  msg-sample msg-rtwrite msg-backpressure msg-kill msg-errors msg-reset
  cov-slm-conflict cov-occupancy cov-miss-full cov-kill-writes cov-kill-stores cov-decerr cov-inval-fill cov-kill-slm
  case:if_else case:loop_break case:sfu_each case:sfu_guarded case:store_data_hazard
  dir:r6-ctrl-first:r6_pairs_a dir:r3-reenable:r3_rewrite_a
  dir:stack-limit:stack_nest_a dir:reset:reset_midflight_a dir:slm-window:slm_extend_a
  dir:preempt-empty:preempt_empty_a dir:preempt-stack16:preempt_stack16_a
  dir:preempt-refused:preempt_refused_a
  dir:preempt-image-fields:preempt_image_fields_a dir:preempt-quota-lowered:preempt_quota_lowered_a
  dir:preempt-save-error:preempt_save_error_a
  dir:preempt-restore-error-header:preempt_restore_error_header_a
  dir:preempt-restore-error-record:preempt_restore_error_record_a
)
tests_c=(rand-arith+LENGTH=100 smoke corner faults)
[ -n "${COV_TESTS_G+x}" ] && read -r -a tests_g <<<"$COV_TESTS_G"
[ -n "${COV_TESTS_C+x}" ] && read -r -a tests_c <<<"$COV_TESTS_C"

passed=0
failed=0
failures=()

# Write the file list of a variant: the directed testbench top, which also runs the common
# tests when +DIRECTED is absent, with the coverage modules bound in
prepare() {
  local variant=$1 dir="$build/src_$1"
  echo "[coverage] $variant: preparing sources"
  BUILD="$build/src" VARIANT=$variant SIMULATORS=none dv/tests/directed/run.sh >"$build/logs/prepare_$variant.log" 2>&1 ||
    { echo "[coverage] FAIL: directed sources of $variant"; return 1; }
  mkdir -p "$dir"
  sed 's/ceu_directed_pkg::ceu_directed::run(env, test);/if ($test$plusargs("DIRECTED")) ceu_directed_pkg::ceu_directed::run(env, test); else ceu_tests::run(env, test);/' \
    "$build/src/$variant/tb_directed.sv" >"$dir/tb_cov.sv"
  grep -q 'ceu_tests::run' "$dir/tb_cov.sv" || { echo "[coverage] FAIL: no test call to replace"; return 1; }
  {
    echo "dv/cov/coverage.vlt"
    sed "s#^$build/src/$variant/tb_directed.sv\$#$dir/tb_cov.sv#" "$build/src/$variant/files.f"
    echo "-f dv/cov/cov.f"
  } >"$dir/files.f"
  grep -q "tb_cov.sv" "$dir/files.f" || { echo "[coverage] FAIL: file list of $variant"; return 1; }
}

# Compile G's model at -O1 and its start-up code at -O0, which takes under half the compile
# time of the default -Os for about the same run time. C runs few tests, so all of it is -O0.
build_variant() {
  local variant=$1 start=$SECONDS opt="OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
  [ "$variant" = c ] && opt="OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
  echo "[coverage] $variant: building with coverage"
  if ! verilator --binary --timing --assert --coverage-line --coverage-user -Wno-fatal -Wno-lint \
    -Wwarn-IMPLICIT -Wno-style --timescale 1ns/1ps -j "$jobs" --top-module tb -f "$build/src_$variant/files.f" \
    -Mdir "$build/vl_$variant" -o vtb -MAKEFLAGS "$opt" \
    >"$build/logs/build_$variant.log" 2>&1; then
    tail -n 20 "$build/logs/build_$variant.log"
    echo "[coverage] FAIL: $variant build"
    return 1
  fi
  # Fail on a bound signal that the RTL no longer has, which would otherwise become an
  # undriven implicit net and leave its bins empty
  if grep -q '%Warning-IMPLICIT: dv/cov/' "$build/logs/build_$variant.log"; then
    grep '%Warning-IMPLICIT: dv/cov/' "$build/logs/build_$variant.log"
    echo "[coverage] FAIL: $variant binds a signal the design does not have"
    return 1
  fi
  echo "[coverage] $variant: built in $((SECONDS - start))s"
}

# Run one test on the variant's binary; its log must end with "N passed, 0 failed"
run_one() {
  local variant=$1 entry=$2 name args=() extra=() log hex start=$SECONDS
  case "$entry" in
    case:*)
      name=${entry#case:}
      hex="$build/src_$variant/$name.hex"
      python3 dv/asm/ceu_asm.py --base 0x10000 "dv/tests/cases/$name.s" -o "$hex" >/dev/null ||
        { echo "FAIL $variant-$entry assemble"; return 1; }
      args=(+TEST=case "+HEX=$hex" "+SEED_NAME=$name")
      ;;
    dir:*)
      IFS=: read -r _ name seed <<<"$entry"
      args=(+DIRECTED "+TEST=$name" "+SEED_NAME=$seed" "+CASES=$build/src/$variant/cases")
      name="dir-$name"
      ;;
    *)
      name=${entry%%+*}
      args=("+TEST=$name" "+SEED_NAME=$name")
      [ "$name" != "$entry" ] && IFS=+ read -r -a extra <<<"${entry#*+}" &&
        for arg in "${extra[@]}"; do args+=("+$arg"); done
      ;;
  esac
  log="$build/logs/${variant}_$name.log"
  timeout "${COV_TEST_TIMEOUT:-900}" "$build/vl_$variant/vtb" "${args[@]}" \
    "+verilator+coverage+file+$build/dat/${variant}_$name.dat" >"$log" 2>&1
  local status=$?
  if [ "$status" -eq 0 ] && grep -qE '^[a-z0-9-]+: [1-9][0-9]* passed, 0 failed' "$log" &&
    [ -s "$build/dat/${variant}_$name.dat" ]; then
    echo "PASS $variant-$name $((SECONDS - start))s"
  else
    echo "FAIL $variant-$name $((SECONDS - start))s exit $status"
    grep -E '%Error|ERROR|FATAL|failed' "$log" | head -n 5 | sed 's/^/  /'
  fi
}

# Prepare and build both variants at once, because a build spends its first
# minutes in one thread
declare -A setup
for variant in g c; do
  if [ "$variant" = g ]; then count=${#tests_g[@]}; else count=${#tests_c[@]}; fi
  [ "$count" -gt 0 ] || continue
  { prepare "$variant" && build_variant "$variant"; } &
  setup[$variant]=$!
done
built=()
for variant in g c; do
  [ -n "${setup[$variant]:-}" ] || continue
  if wait "${setup[$variant]}"; then
    built+=("$variant")
  else
    failed=$((failed + 1))
    failures+=("$variant-build")
  fi
done

# Run the tests of every variant that built in one queue, COV_JOBS at a time,
# C first, because its model is compiled without optimization and runs slowest
queue=()
for variant in c g; do
  [[ " ${built[*]} " == *" $variant "* ]] || continue
  if [ "$variant" = g ]; then list=("${tests_g[@]}"); else list=("${tests_c[@]}"); fi
  for entry in "${list[@]}"; do queue+=("$variant" "$entry"); done
done
export -f run_one
export build
printf '%s\n' "${queue[@]}" | xargs -r -P "$jobs" -n 2 bash -c 'run_one "$0" "$1"' |
  tee "$build/logs/runs.txt"
passed=$((passed + $(grep -c '^PASS' "$build/logs/runs.txt")))
while read -r line; do
  failed=$((failed + 1))
  failures+=("$(cut -d' ' -f2 <<<"$line")")
done < <(grep '^FAIL' "$build/logs/runs.txt")

# Merge every run
if ls "$build"/dat/*.dat >/dev/null 2>&1; then
  verilator_coverage --write "$build/merged.dat" "$build"/dat/*.dat >"$build/logs/merge.log" 2>&1 ||
    { echo "[coverage] FAIL: merge"; failed=$((failed + 1)); failures+=(merge); }
else
  echo "[coverage] FAIL: no coverage data"
  failed=$((failed + 1))
  failures+=(merge)
fi

for name in "${failures[@]}"; do echo "[coverage] failed: $name"; done
echo "[coverage] builds and runs took ${SECONDS}s"
echo "coverage-tests: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
