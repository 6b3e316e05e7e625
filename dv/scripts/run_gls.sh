#!/usr/bin/env bash
# ============================================================================
# run_gls.sh : gate-level reset and top-level test of the small build
# ============================================================================
# Usage: run_gls.sh [reset|test|all]
# Both checks run in Icarus Verilog on the netlist of
# `make synth SYNTH_RUNS=small:lbp_top`, with the ASAP7 cell models of the
# OpenROAD flow in $FLOW_HOME and the macro models. The test replays one
# top-level case, first on the RTL to check the bench and the case, then
# on the netlist. GLS_CASE names the case (default fold_job) and
# GLS_MAX_CYCLES the bench's cycle watchdog (default 200000).

set -euo pipefail
cd "$(dirname "$0")/../.."
kind=${1:-all}
case_name=${GLS_CASE:-fold_job}
max_cycles=${GLS_MAX_CYCLES:-200000}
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
for tool in iverilog vvp python3; do
  command -v "$tool" > /dev/null || fail "$tool not found"
done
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

# Icarus build, skipped when the simulation image is newer than every input
compile() {
  local image=$1 top=$2 log=$3
  shift 3
  local input
  for input in "$@"; do
    if [[ ! -f $image || $input -nt $image ]]; then
      rm -f "$image"
      if ! /usr/bin/time -v iverilog -g2012 -o "$image" -s "$top" "$@" > "$log" 2>&1; then
        tail -20 "$log"
        fail "Icarus build of $top, log $log"
      fi
      return
    fi
  done
}

# Wall time and peak memory of a /usr/bin/time -v log
usage() {
  local log=$1
  local wall memory
  wall=$(sed -n 's/^.*Elapsed (wall clock) time (h:mm:ss or m:ss): //p' "$log")
  memory=$(sed -n 's/^.*Maximum resident set size (kbytes): //p' "$log")
  [[ -n $wall && -n $memory ]] || fail "no time or memory figure in $log"
  echo "$wall, $((memory / 1024)) MB"
}

# ----------------------------------------------------------------------------
# Reset from unknown state
# ----------------------------------------------------------------------------
# Icarus starts every net, flip-flop and RAM word at X, and no model of the
# netlist has an initial value.
run_reset() {
  local log=$work/reset.log
  echo "gls reset: compiling $netlist"
  compile "$work/reset.vvp" tb_gls_reset "$work/reset_build.log" \
    "$netlist" "${cells[@]}" "${macros[@]}" dv/tb/tb_gls_reset.sv
  /usr/bin/time -v vvp -n "$work/reset.vvp" > "$log" 2>&1 || fail "Icarus run, log $log"

  # Five sampled cycles, no failed value and the closing line
  local cycles
  cycles=$(grep -cE '^cycle [0-9]+ after reset: controls [01]{14}$' "$log" || true)
  if [[ $cycles -ne 5 ]] || grep -q '^FAIL' "$log" || ! grep -q '^GLS RESET PASSED$' "$log"; then
    grep -E '^(FAIL|cycle)' "$log" | head -20 || true
    fail "reset from X, log $log"
  fi
  echo "gls reset: PASS ($cycles cycles checked, run $(usage "$log"), log $log)"
}

# ----------------------------------------------------------------------------
# Top-level test
# ----------------------------------------------------------------------------
# The closing line must name every record of the case's expect files, each
# record must have its own matched line, and the job must span two windows
# or more.
check_test_log() {
  local log=$1 what=$2 records=$3
  local passed matched
  if grep -q '^GLS TEST FAILED' "$log"; then
    grep -A1 '^GLS TEST FAILED' "$log"
    fail "$case_name on the $what, log $log"
  fi
  passed=$(sed -nE 's/^GLS TEST PASSED: ([0-9]+) records of [0-9]+ beats matched in [0-9]+ cycles$/\1/p' "$log")
  matched=$(grep -cE '^\[[0-9]+\] record [0-9]+ matched$' "$log" || true)
  if [[ -z $passed || $passed -ne $records || $matched -ne $records ]]; then
    tail -5 "$log"
    fail "$case_name on the $what: closing line or record count missing ($matched of $records matched), log $log"
  fi
}

run_test() {
  local case_dir=$work/cases/$case_name
  local rtl_files records
  local plusargs=("+case=$(pwd)/$case_dir" "+max_cycles=$max_cycles")

  rm -rf "$case_dir"
  mkdir -p "$case_dir"
  PYTHONPATH=. python3 -m dv.model.cases "$case_name" "$case_dir" > "$work/case.log" 2>&1 \
    || fail "case generation, log $work/case.log"
  [[ $(cat "$case_dir/build.txt") == small ]] || fail "$case_name is not a case of the small build"
  records=$(cat "$case_dir"/records_*.txt | awk '$1 == 1' | wc -l)
  [[ $records -ge 2 ]] || fail "$case_name expects $records records, fewer than two windows"

  # The bench and the case on the RTL with the macro models
  rtl_files=$(grep -E '\.v$' rtl/lbp_small.f)
  echo "gls test: $case_name on the RTL"
  # shellcheck disable=SC2086
  compile "$work/test_rtl.vvp" tb_gls_top "$work/test_rtl_build.log" \
    -D LBP_SYNTH_MACROS -I rtl/include -I rtl/include/small \
    $rtl_files "${macros[@]}" dv/tb/tb_gls_top.sv
  /usr/bin/time -v vvp -n "$work/test_rtl.vvp" "${plusargs[@]}" > "$work/test_rtl.log" 2>&1 \
    || fail "Icarus run on the RTL, log $work/test_rtl.log"
  check_test_log "$work/test_rtl.log" RTL "$records"
  echo "gls test: RTL PASS ($records records, run $(usage "$work/test_rtl.log"))"

  # The same on the netlist
  echo "gls test: $case_name on $netlist"
  compile "$work/test.vvp" tb_gls_top "$work/test_build.log" \
    "$netlist" "${cells[@]}" "${macros[@]}" dv/tb/tb_gls_top.sv
  /usr/bin/time -v vvp -n "$work/test.vvp" "${plusargs[@]}" > "$work/test.log" 2>&1 \
    || fail "Icarus run on the netlist, log $work/test.log"
  check_test_log "$work/test.log" netlist "$records"
  echo "gls test: PASS $case_name, $records records (run $(usage "$work/test.log"), log $work/test.log)"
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
