#!/usr/bin/env bash
# Routed netlist against RTL with eqcheck

set -euo pipefail

if [ $# -lt 4 ]; then
  echo "usage: tools/equiv.sh BLOCK TOP NETLIST WORK_DIR [-G p=v] [-f list] .." >&2
  exit 2
fi
block="$1" top="$2" netlist="$3" work="$4"
shift 4
lib_dir="${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/lib/NLDM"
macros=(fakeram7_256x32 fakeram7_128x64 fakeregfile_128x64 fakeregfile_32x46)
cell_libs=(asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
[ -f "$netlist" ] || { echo "FAIL $block equivalence: no netlist $netlist"; exit 1; }

# Inputs one folder below the folder the checker runs in, which must be no link
rm -rf "$work"
mkdir -p "$work/in"
work="$(cd "$work" && pwd -P)"
cp "$netlist" "$work/in/net.v"

# Stages of the block's synthesis, where EQUIV_HINTS names them, guide the
# search; eqcheck believes nothing in them, so they weaken no claim
if [ -n "${EQUIV_HINTS:-}" ]; then
  [ -d "$EQUIV_HINTS" ] || { echo "FAIL $block equivalence: no synthesis stages in $EQUIV_HINTS"; exit 1; }
  cp -r "$EQUIV_HINTS" "$work/in/stages"
fi

# Write the reference with the macros as black boxes, as synthesis reads the RTL
macro_libs=()
for macro in "${macros[@]}"; do
  macro_libs+=(--lib "$lib_dir/$macro.lib")
done
echo "equiv: $block reference"
if ! gatesyn ref --top "$top" -D CEU_RAM_MACROS "${macro_libs[@]}" --ignore-assertions \
  --findings "$work/in/findings.txt" -o "$work/in/ref.v" "$@" > "$work/ref.log" 2>&1; then
  tail -5 "$work/ref.log"
  echo "FAIL $block equivalence: reference not written"
  exit 1
fi

# The golden's unknowns are free, so list any that the findings name
if grep -E '^(x|z|undriven|full_case|parallel_case|latch|stop) ' "$work/in/findings.txt" > "$work/unknowns.txt"; then
  echo "equiv: $block reference findings:"
  head -20 "$work/unknowns.txt"
fi

# Job: every library, both designs' macros as the same boxes, one clock
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  printf "liberty_files: ["
  separator=""
  for lib in "${cell_libs[@]}"; do
    printf "%s'%s'" "$separator" "$lib_dir/$lib"
    separator=", "
  done
  for macro in "${macros[@]}"; do
    printf ", '%s'" "$lib_dir/$macro.lib"
  done
  echo "]"
  echo "ignored_cells: ['TAPCELL_ASAP7_75t_R', 'FILLERxp5_ASAP7_75t_R', 'FILLER_ASAP7_75t_R', 'DECAPx1_ASAP7_75t_R', 'DECAPx2_ASAP7_75t_R', 'DECAPx4_ASAP7_75t_R', 'DECAPx6_ASAP7_75t_R', 'DECAPx10_ASAP7_75t_R']"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  # A block without a clock takes an empty list (EQUIV_CLOCKS set but empty)
  clocks="${EQUIV_CLOCKS-clk}"
  if [ -n "$clocks" ]; then
    echo "clock: ['$clocks']"
  else
    echo "clock: []"
  fi
  # A block whose units register its reset names the reset and holds it
  # long enough to pass through that register (EQUIV_RESET, EQUIV_RESET_CYCLES)
  if [ -n "${EQUIV_RESET:-}" ]; then
    echo "reset: {${EQUIV_RESET}: 0}"
    echo "reset_cycles: ${EQUIV_RESET_CYCLES:-2}"
  fi
  # Registers that no reset sets may power up as what the reset leaves
  if [ -n "${EQUIV_UNSET:-}" ]; then
    echo "unset_registers: ${EQUIV_UNSET}"
  fi
  if [ -n "${EQUIV_HINTS:-}" ]; then
    echo "hints: ['in/stages']"
  fi
  echo "budget_wall_s: ${EQUIV_WALL_S:-1800}"
  echo "threads: ${EQUIV_THREADS:-2}"
  echo "report_json: 'report.json'"
} > "$work/job.yaml"

# Only exit 0 passes; 2 is no answer and fails as well
echo "equiv: $block proving"
status=0
(cd "$work" && eqcheck --config job.yaml > eqcheck.log 2>&1) || status=$?
verdict="$(grep -o 'Verdict: [A-Z-]*' "$work/eqcheck.log" | tail -1 | sed 's/Verdict: //')"
if [ "$status" -eq 0 ]; then
  echo "PASS $block equivalence: ${verdict:-no verdict line}"
else
  grep 'Verdict:' "$work/eqcheck.log" | tail -1 | cut -c1-300 || true
  echo "FAIL $block equivalence: exit $status ${verdict:-no verdict line}"
  exit 1
fi
