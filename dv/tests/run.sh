#!/usr/bin/env bash
# Build and run the top-level tests and the testbench self-tests
#
# Usage: dv/tests/run.sh [--sim ext|verilator] [--variant g|c] [--seed-name NAME] TEST [+ARG...]
#
# TEST is one of fp-selftest, asm-selftest, axi-selftest, mem-ref-selftest, smoke, rand-arith,
# occupancy, benchmark, corner, rand-ctrl, drr, faults, reset, dispatch, kill, apb, the memory
# tests mem-*, the preemption tests preempt-* (see dv/tests/ceu_tests.sv), case:FILE.s for a
# program in dv/tests/cases, or all.
# The external simulator command comes from $SIM and $SIM_FLAGS, or from tools/tools.mk.

set -euo pipefail

root="$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)"
build="$root/build/dv"
sim="ext"
variant="g"
seed_name=""
test=""
plusargs=()

while [ $# -gt 0 ]; do
  case "$1" in
    --sim) sim="$2"; shift 2 ;;
    --variant) variant="$2"; shift 2 ;;
    --seed-name) seed_name="$2"; shift 2 ;;
    +SEED_NAME=*) seed_name="${1#+SEED_NAME=}"; shift ;;
    +*) plusargs+=("$1"); shift ;;
    -h|--help) sed -n '2,10p' "$0"; exit 0 ;;
    *) test="$1"; shift ;;
  esac
done
[ -n "$test" ] || { echo "run.sh: no test named" >&2; exit 2; }
mkdir -p "$build"
cd "$root"

# Take the simulator command from the tool include unless the caller set it
if [ -z "${SIM:-}" ]; then
  SIM="$(make -s --no-print-directory -f tools/tools.mk --eval 'show-sim: ; @echo $(SIM)' show-sim)"
  SIM_FLAGS="$(make -s --no-print-directory -f tools/tools.mk --eval 'show-flags: ; @echo $(SIM_FLAGS)' show-flags)"
fi
SIM_FLAGS="${SIM_FLAGS:-}"

# Run one simulation: file list, top, plusargs
simulate() {
  local list="$1" top="$2" tag="$3"
  shift 3
  local defines=()
  [ "$variant" = "c" ] && defines=(+define+CEU_TB_C)
  if [ "$sim" = "verilator" ]; then
    local dir="$build/vl_${tag}"
    echo "run.sh: building $top for $tag with Verilator"
    verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps \
      -j 2 --top-module "$top" -Mdir "$dir" -o "V$top" "${defines[@]}" $list > "$dir.build.log" 2>&1 \
      || { tail -30 "$dir.build.log"; echo "run.sh: build failed"; return 1; }
    "$dir/V$top" "$@"
  else
    echo "run.sh: simulating $top"
    # shellcheck disable=SC2086
    $SIM $SIM_FLAGS $list --top "$top" "${defines[@]}" "$@"
  fi
}

rtl_list="-f rtl/ceu_${variant}.f"
status=0

# Run every test in turn and summarise
if [ "$test" = "all" ]; then
  passed=0
  failed=()
  tests=(fp-selftest asm-selftest axi-selftest mem-ref-selftest smoke rand-arith occupancy
    benchmark corner rand-ctrl drr faults reset dispatch kill apb mem-bandwidth mem-review-1
    mem-review-2 mem-review-4 mem-r3 mem-r4 mem-r5 mem-r10 mem-kill-slm mem-isolation
    mem-random-1 mem-random-2 mem-random-3 mem-backpressure mem-reset mem-errors drr-lsu
    mem-share-light mem-slm-block mem-kill-half mem-kill-atomic preempt-random-a preempt-random-b
    preempt-relocate preempt-image-edit preempt-rate)
  for case_file in dv/tests/cases/*.s; do tests+=("case:$case_file"); done
  for name in "${tests[@]}"; do
    echo "run.sh: === $name"
    if "$0" --sim "$sim" --variant "$variant" "$name" "${plusargs[@]}"; then
      passed=$((passed + 1))
    else
      failed+=("$name")
    fi
  done
  echo "run.sh: all: ${passed} passed, ${#failed[@]} failed ${failed[*]:-}"
  [ "${#failed[@]}" -eq 0 ]
  exit $?
fi

case "$test" in
  fp-selftest)
    echo "run.sh: generating FP vectors"
    python3 dv/fp/gen_fp_vectors.py "$build/vec" > "$build/vec.log"
    simulate "-f dv/model/fp_selftest.f" ceu_fp_selftest fp "+VEC_DIR=$build/vec" || status=$?
    ;;
  asm-selftest)
    python3 dv/asm/test_ceu_asm.py || status=$?
    ;;
  axi-selftest)
    simulate "-f dv/tests/axi_selftest.f" ceu_axi_selftest axi || status=$?
    ;;
  mem-ref-selftest)
    simulate "-f dv/tb/ceu_mem_selftest.f" ceu_mem_selftest mem_ref || status=$?
    ;;
  case:*)
    source_file="${test#case:}"
    hex="$build/$(basename "$source_file" .s).hex"
    python3 dv/asm/ceu_asm.py --base 0x10000 "$source_file" -o "$hex"
    simulate "-f dv/tb/tb.f $rtl_list" tb "tb_$variant" +TEST=case "+HEX=$hex" \
      "+SEED_NAME=${seed_name:-$(basename "$source_file" .s)}" "${plusargs[@]}" || status=$?
    ;;
  *)
    simulate "-f dv/tb/tb.f $rtl_list" tb "tb_$variant" "+TEST=$test" \
      "+SEED_NAME=${seed_name:-$test}" "${plusargs[@]}" || status=$?
    ;;
esac

if [ "$status" -ne 0 ]; then
  echo "run.sh: $test FAILED (exit $status)"
else
  echo "run.sh: $test passed"
fi
exit "$status"
