#!/usr/bin/env bash
# ============================================================================
# run_synth.sh : ORFS synthesis and slow-corner timing of both builds
# ============================================================================
# Usage: syn/run_synth.sh [RUN ...], where a run is BUILD:TOP, for example
# small:lbp_top or large:lbp_cnp_array. BUILD:units stands for every unit
# module of the build, each synthesized as its own top. Without arguments
# the small build runs whole and the large build unit by unit.

set -euo pipefail
cd "$(dirname "$0")/.."
repo=$(pwd)

if [[ -z "${FLOW_HOME:-}" || ! -f "$FLOW_HOME/Makefile" ]]; then
  echo "run_synth: FLOW_HOME does not point to an OpenROAD flow" >&2
  exit 1
fi
for tool in yosys sta python3; do
  if ! command -v "$tool" > /dev/null; then
    echo "run_synth: $tool not found" >&2
    exit 1
  fi
done

units="lbp_host lbp_loader lbp_ctx_store lbp_ingest lbp_sched lbp_edge_mem
       lbp_vpu lbp_cnp_array lbp_synd_check lbp_leg_ctrl lbp_sol_select
       lbp_commit"

requested=("$@")
if [[ ${#requested[@]} -eq 0 ]]; then
  requested=(small:lbp_top large:units)
fi

runs=()
for request in "${requested[@]}"; do
  build=${request%%:*}
  top=${request#*:}
  if [[ "$top" == units ]]; then
    for unit in $units; do
      runs+=("$build:$unit")
    done
  else
    runs+=("$build:$top")
  fi
done

# ----------------------------------------------------------------------------
# Synthesis and timing, one run at a time
# ----------------------------------------------------------------------------
mkdir -p "$repo/build/syn"
report_args=()
for run in "${runs[@]}"; do
  build=${run%%:*}
  top=${run#*:}
  work="$repo/build/syn/$build"
  flow_args=(-C "$FLOW_HOME" --no-print-directory
             DESIGN_CONFIG="$repo/syn/config.mk" WORK_HOME="$work"
             LBP_REPO="$repo" LBP_BUILD="$build" LBP_TOP="$top")
  results="$work/results/asap7/lbp_${build}_${top}/base"
  reports="$work/reports/asap7/lbp_${build}_${top}/base"
  logs="$work/logs/asap7/lbp_${build}_${top}/base"

  echo "synth $build $top"
  if ! make "${flow_args[@]}" synth > "$work.$top.log" 2>&1; then
    echo "run_synth: synthesis of $build $top failed, see $work.$top.log" >&2
    exit 1
  fi

  lib_files=$(make -s "${flow_args[@]}" print-LIB_FILES | sed -n 's/^LIB_FILES: //p')
  if [[ -z "$lib_files" ]]; then
    echo "run_synth: no library files for $build $top" >&2
    exit 1
  fi

  echo "sta   $build $top"
  mkdir -p "$reports"
  rm -f "$reports"/sta_*.txt
  if ! LBP_RESULTS_DIR="$results" LBP_REPORTS_DIR="$reports" LBP_TOP="$top" \
      LBP_LIB_FILES="$lib_files" LBP_SDC_FILE="$repo/syn/constraint.sdc" \
      sta -no_init -no_splash -exit syn/sta.tcl > "$logs/sta.log" 2>&1; then
    echo "run_synth: timing of $build $top failed, see $logs/sta.log" >&2
    exit 1
  fi
  report_args+=("$build:$top:$reports:$results")
done

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------
python3 syn/report.py "${report_args[@]}" | tee "$repo/build/syn/summary.txt"
