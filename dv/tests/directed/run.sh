#!/usr/bin/env bash
# Build and run the directed top-level tests in the simulator and in Verilator
#
# usage: run.sh [TEST...]   (default: every test below)
# Set SIMULATORS to "sim" (the simulator of tools/tools.mk), "verilator" or both (default
# both), and VARIANT to g or c (default g). SIMULATORS=none only writes the programs and the
# file list, and DIRECTED_PREPARED=1 runs on those already written.

set -u
cd "$(dirname "$0")/../../.."
variant=${VARIANT:-g}
build=${BUILD:-build/dv2}/$variant
simulators=${SIMULATORS:-sim verilator}
mkdir -p "$build/cases"
# Take the simulator command from the tool include unless the caller set it
if [ -z "${SIM:-}" ]; then
  SIM="$(make -s --no-print-directory -f tools/tools.mk --eval 'show-sim: ; @echo $(SIM)' show-sim)"
  SIM_FLAGS="$(make -s --no-print-directory -f tools/tools.mk --eval 'show-flags: ; @echo $(SIM_FLAGS)' show-flags)"
fi
SIM_FLAGS="${SIM_FLAGS:-}"
[ -n "$SIM" ] || { echo "[directed] FAIL: no simulator command in tools/tools.mk"; exit 1; }

case "$variant" in
  g) define="" ;;
  c) define="+define+CEU_TB_C" ;;
  *) echo "[directed] FAIL: unknown variant $variant"; exit 1 ;;
esac

# Test name and its readable seed name
tests=(
  "r6-ctrl-first:r6_pairs_a"
  "r2-fragment:r2_pool_a"
  "barrier:barrier_mixed_a"
  "icache:icache_latency_a"
  "r3-reenable:r3_rewrite_a"
  "apb-traffic:apb_rules_a"
  "stack-limit:stack_nest_a"
  "kill-drain:kill_barrier_a"
  "reset:reset_midflight_a"
  "drr-alternate:drr_4211_a"
  "slm-window:slm_extend_a"
  "wg-cancel:wg_cancel_sweep_a"
  "apb-disable-header:apb_disable_header_a"
  "apb-kill-fault:apb_kill_fault_a"
  "apb-disable-fault:apb_disable_fault_a"
  "preempt-refused:preempt_refused_a"
  "preempt-kill-stop:preempt_kill_stop_a"
  "preempt-kill-quiesce:preempt_kill_quiesce_a"
  "preempt-kill-write:preempt_kill_write_a"
  "preempt-kill-saved:preempt_kill_saved_a"
  "preempt-kill-wait:preempt_kill_wait_a"
  "preempt-kill-stream:preempt_kill_stream_a"
  "preempt-reset-save:preempt_reset_save_a"
  "preempt-reset-restore:preempt_reset_restore_a"
  "preempt-fault-race:preempt_fault_race_a"
  "preempt-save-error:preempt_save_error_a"
  "preempt-restore-error-header:preempt_restore_error_header_a"
  "preempt-restore-error-record:preempt_restore_error_record_a"
  "preempt-image-fields:preempt_image_fields_a"
  "preempt-quota-lowered:preempt_quota_lowered_a"
  "preempt-loads:preempt_loads_a"
  "preempt-barrier:preempt_barrier_a"
  "preempt-ctrl-stop:preempt_ctrl_stop_a"
  "preempt-stack16:preempt_stack16_a"
  "preempt-exited:preempt_exited_a"
  "preempt-empty:preempt_empty_a"
  "preempt-open-wg:preempt_open_wg_a"
  "preempt-p2:preempt_p2_a"
  "preempt-two-resumes:preempt_two_resumes_a"
  "preempt-resume-headroom:preempt_resume_headroom_a"
  "preempt-p3-stream:preempt_p3_stream_a"
  "preempt-fp64:preempt_fp64_a"
  "preempt-sampler:preempt_sampler_a"
)
if [ $# -gt 0 ]; then
  selected=()
  for want in "$@"; do
    for entry in "${tests[@]}"; do [ "${entry%%:*}" = "$want" ] && selected+=("$entry"); done
  done
  tests=("${selected[@]}")
fi

# Under make test the programs and the file list are written once, before the
# batches record their tests, so that no test rewrites them under another
if [ "${DIRECTED_PREPARED:-0}" = 1 ]; then
  for file in "$build/files.f" "$build/tb_directed.sv" "$build/cases/r6_ctrl_first.hex"; do
    [ -s "$file" ] || { echo "[directed] FAIL: $file was not prepared"; exit 1; }
  done
else
  # Assemble the hand-written programs at the addresses the tests load them to
  echo "[directed] assembling programs"
  assemble() {
    python3 dv/asm/ceu_asm.py "dv/tests/cases/directed/$1.s" --base "$2" -o "$build/cases/$1.hex" ||
      { echo "[directed] FAIL: cannot assemble $1"; exit 1; }
  }
  assemble r6_ctrl_first 0x00200000
  assemble barrier 0x00210000
  assemble r3_old 0x00300000
  assemble r3_new 0x00300000
  assemble r3_inval_c 0x00310000
  assemble r3_inval_d 0x00310000

  # Testbench top that runs the directed tests in place of the common ones
  sed 's/ceu_tests::run(env, test);/ceu_directed_pkg::ceu_directed::run(env, test);/' \
    dv/tb/tb_top.sv > "$build/tb_directed.sv"
  grep -q 'ceu_directed::run' "$build/tb_directed.sv" ||
    { echo "[directed] FAIL: the testbench top no longer has the test call to replace"; exit 1; }

  cat > "$build/files.f" <<FILES
$define
+incdir+rtl/include
+incdir+dv/model
+incdir+dv/tb
+incdir+dv/asm
+incdir+dv/tests
+incdir+dv/tests/directed
-f rtl/ceu_$variant.f
dv/model/ceu_model_pkg.sv
dv/tb/ceu_tb_if.sv
dv/tb/ceu_tb_pkg.sv
dv/tb/ceu_done_mon.sv
dv/tests/directed/ceu_directed_pkg.sv
dv/tb/ceu_ret_mon.sv
-f dv/chk/top_chk.f
dv/tb/ceu_rfw_mon.sv
dv/tb/ceu_reset_chk.sv
dv/tests/directed/ceu_dir_side.sv
dv/tests/directed/ceu_dir_race_mon.sv
$build/tb_directed.sv
FILES
fi

passed=0
failed=0
failures=()
record() {
  if [ "$1" = PASS ]; then passed=$((passed + 1)); else failed=$((failed + 1)); failures+=("$2"); fi
  echo "[directed] $1 $2"
}
verdict() {
  local log=$1 status=$2 summary
  summary=$(grep -E '^[a-z0-9-]+: [0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
  if [ "$status" -ne 0 ] || [ -z "$summary" ] || ! grep -qE ': [1-9][0-9]* passed, 0 failed' <<<"$summary"; then
    echo FAIL
  else
    echo PASS
  fi
}

if [[ " $simulators " == *" sim "* ]]; then
  for entry in "${tests[@]}"; do
    name=${entry%%:*}
    seed=${entry##*:}
    log="$build/sim_$name.log"
    echo "[directed] simulator, $variant: $name, seed $seed"
    # shellcheck disable=SC2086
    timeout 900 $SIM $SIM_FLAGS -f "$build/files.f" --top tb +TEST="$name" +SEED_NAME="$seed" \
      +CASES="$build/cases" >"$log" 2>&1
    status=$?
    result=$(verdict "$log" "$status")
    grep -E '^[a-z0-9-]+: [0-9]+ passed' "$log" | tail -n 1
    [ "$result" = FAIL ] && grep -E 'ERROR|FATAL|Error' "$log" | head -n 8
    record "$result" "simulator $variant $name"
  done
fi

if [[ " $simulators " == *" verilator "* ]]; then
  echo "[directed] Verilator build"
  if verilator --binary --timing --assert -j 2 --timescale 1ns/1ps -Wno-fatal -Wno-lint \
    -Wno-style --top-module tb -f "$build/files.f" --Mdir "$build/verilator" -o vsim \
    >"$build/verilator_build.log" 2>&1; then
    for entry in "${tests[@]}"; do
      name=${entry%%:*}
      seed=${entry##*:}
      log="$build/verilator_$name.log"
      echo "[directed] Verilator, $variant: $name, seed $seed"
      timeout 900 "$build/verilator/vsim" +verilator+error+limit+100000 +TEST="$name" \
        +SEED_NAME="$seed" +CASES="$build/cases" >"$log" 2>&1
      status=$?
      result=$(verdict "$log" "$status")
      grep -E '^[a-z0-9-]+: [0-9]+ passed' "$log" | tail -n 1
      [ "$result" = FAIL ] && grep -E '%Error|ERROR|FATAL' "$log" | head -n 8
      record "$result" "verilator $variant $name"
    done
  else
    tail -n 20 "$build/verilator_build.log"
    record FAIL "verilator $variant build"
  fi
fi

echo "[directed] $passed passed, $failed failed"
for name in "${failures[@]}"; do echo "[directed] failed: $name"; done
[ "$failed" -eq 0 ]
