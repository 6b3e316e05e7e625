#!/usr/bin/env bash
# ============================================================================
# run_gls.sh : gate-level reset and top-level test of the small build
# ============================================================================
# Usage: run_gls.sh [reset|test|all]
# Both checks take the netlist of `make synth SYNTH_RUNS=small:lbp_top` and
# the ASAP7 cell models of the OpenROAD flow in $FLOW_HOME. The reset check
# runs in Icarus from unknown state, the test in Verilator with the
# top-level testbench. GLS_CASE names the case (default
# single_error_commit), LBP_BUILD_JOBS the Verilator build jobs (default
# 2) and GLS_MEMORY_GB the memory limit of the build (default 10).

set -euo pipefail
cd "$(dirname "$0")/../.."
kind=${1:-all}
case_name=${GLS_CASE:-single_error_commit}
netlist=build/syn/small/results/asap7/lbp_small_lbp_top/base/1_2_yosys.v
work=build/gls

fail() {
  echo "GLS FAILED: $*"
  exit 1
}

# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------
[[ -f $netlist ]] || fail "no netlist $netlist, run make synth SYNTH_RUNS=small:lbp_top"
[[ -n ${FLOW_HOME:-} ]] || fail "FLOW_HOME is not set"
cell_dir=$FLOW_HOME/platforms/asap7/verilog/stdcell
cells=()
for group in AO INVBUF OA SEQ SIMPLE; do
  file=$(ls "$cell_dir"/asap7sc7p5t_${group}_RVT_TT_*.v 2> /dev/null | head -1)
  [[ -n $file ]] || fail "no $group cell models in $cell_dir"
  cells+=("$file")
done
cells+=("$cell_dir/empty.v")
macros=(rtl/common/macro_models/*.v)
mkdir -p "$work"

# ----------------------------------------------------------------------------
# Reset from unknown state (Icarus)
# ----------------------------------------------------------------------------
# Icarus starts every net, flip-flop and RAM word at X, and no model of the
# netlist has an initial value.
run_reset() {
  local log=$work/reset.log
  echo "gls reset: compiling $netlist"
  command -v iverilog > /dev/null || fail "iverilog not found"
  if ! iverilog -g2012 -o "$work/reset.vvp" -s tb_gls_reset \
      "$netlist" "${cells[@]}" "${macros[@]}" dv/tb/tb_gls_reset.sv \
      > "$work/reset_build.log" 2>&1; then
    tail -20 "$work/reset_build.log"
    fail "Icarus build, log $work/reset_build.log"
  fi
  vvp -n "$work/reset.vvp" > "$log" 2>&1 || fail "Icarus run, log $log"

  # Five sampled cycles, no failed value and the closing line
  local cycles
  cycles=$(grep -cE '^cycle [0-9]+ after reset: controls [01]{14}$' "$log" || true)
  if [[ $cycles -ne 5 ]] || grep -q '^FAIL' "$log" || ! grep -q '^GLS RESET PASSED$' "$log"; then
    grep -E '^(FAIL|cycle)' "$log" | head -20 || true
    fail "reset from X, log $log"
  fi
  echo "gls reset: PASS ($cycles cycles checked, log $log)"
}

# ----------------------------------------------------------------------------
# Top-level test (Verilator)
# ----------------------------------------------------------------------------
# The unit checkers and the performance monitor bind to RTL modules that the
# netlist does not have, so only the port checker is kept.
run_test() {
  local build_dir=$work/top
  local binary=$build_dir/obj/Vtb_top
  local case_dir=$work/cases/$case_name
  local log=$work/$case_name.log
  local tb_files

  tb_files=$(grep -E '^dv/tb/.*\.sv$|^\+incdir' dv/tb/files_small.f | grep -v perf_monitor)
  mkdir -p "$build_dir"
  if [[ ! -x $binary || $netlist -nt $binary ]]; then
    echo "gls test: building the testbench on $netlist"
    rm -f "$binary"
    # shellcheck disable=SC2086
    if ! (ulimit -v $((${GLS_MEMORY_GB:-10} * 1024 * 1024)) && exec /usr/bin/time -v verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
        --timescale 1ps/1ps --x-assign unique --x-initial unique \
        -j "${LBP_BUILD_JOBS:-2}" --top-module tb_top -Mdir "$build_dir/obj" \
        "$netlist" "${cells[@]}" "${macros[@]}" $tb_files) \
        > "$build_dir/build.log" 2>&1; then
      tail -20 "$build_dir/build.log"
      fail "Verilator build, log $build_dir/build.log"
    fi
  fi

  rm -rf "$case_dir"
  mkdir -p "$case_dir"
  PYTHONPATH=. python3 -m dv.model.cases "$case_name" "$case_dir" > "$work/case.log" 2>&1 \
    || fail "case generation, log $work/case.log"

  echo "gls test: running $case_name"
  local status=0
  /usr/bin/time -v "$binary" "+case=$(pwd)/$case_dir" +seed_name=baseline +max_cycles=2000000 \
    +verilator+seed+1 +verilator+rand+reset+2 > "$log" 2>&1 || status=$?
  if [[ $status -ne 0 ]] || ! grep -q '^TEST PASSED' "$log" ||
      grep -qE 'TEST FAILED|%Error|%Fatal|Assertion failed' "$log"; then
    grep -E 'TEST FAILED|%Error|%Fatal|Assertion failed' "$log" | head -20 || true
    fail "$case_name on the netlist (exit $status), log $log"
  fi
  echo "gls test: PASS $case_name (log $log)"
}

case $kind in
  reset) run_reset ;;
  test) run_test ;;
  all)
    run_reset
    run_test
    ;;
  *) fail "unknown check $kind" ;;
esac
