#!/usr/bin/env bash
# ============================================================================
# run_synth.sh : ORFS synthesis and slow-corner timing of both builds
# ============================================================================
# Usage: syn/run_synth.sh [RUN ...], where a run is BUILD:TOP, for example
# small:lbp_top or large:lbp_cnp_array. BUILD:units stands for every unit
# module of the build, each synthesized as its own top, and BUILD:TOP:part
# for a submodule that is listed but left out of the build's totals.
# Without arguments the small build runs whole and the large build unit by
# unit. SYNTH_JOBS runs that many flows at once (default 1).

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

# Largest units first, so a parallel run ends sooner
units="lbp_vpu lbp_osd lbp_cnp_array lbp_ctx_store lbp_edge_mem lbp_commit
       lbp_loader lbp_sched lbp_leg_ctrl lbp_synd_check lbp_sol_select
       lbp_ingest lbp_host"

requested=("$@")
if [[ ${#requested[@]} -eq 0 ]]; then
  requested=(small:lbp_top large:units)
fi

runs=()
parts=()
for request in "${requested[@]}"; do
  build=${request%%:*}
  top=${request#*:}
  if [[ "$top" == units ]]; then
    for unit in $units; do
      runs+=("$build:$unit")
      parts+=("")
    done
  elif [[ "$top" == *:part ]]; then
    runs+=("$build:${top%:part}")
    parts+=(":part")
  else
    runs+=("$build:$top")
    parts+=("")
  fi
done

# ----------------------------------------------------------------------------
# One run: synthesis, then timing
# ----------------------------------------------------------------------------
run_one() {
  local build=${1%%:*} top=${1#*:}
  local work="$repo/build/syn/$build"
  local flow_args=(-C "$FLOW_HOME" --no-print-directory
                   DESIGN_CONFIG="$repo/syn/config.mk" WORK_HOME="$work"
                   LBP_REPO="$repo" LBP_BUILD="$build" LBP_TOP="$top")
  local results="$work/results/asap7/lbp_${build}_${top}/base"
  local reports="$work/reports/asap7/lbp_${build}_${top}/base"
  local log="$repo/build/syn/${build}_${top}"
  local lib_files

  echo "synth $build $top"
  if ! make "${flow_args[@]}" synth > "$log.synth.log" 2>&1; then
    echo "run_synth: synthesis of $build $top failed, see $log.synth.log" >&2
    return 1
  fi

  lib_files=$(make -s "${flow_args[@]}" print-LIB_FILES | sed -n 's/^LIB_FILES: //p')
  if [[ -z "$lib_files" ]]; then
    echo "run_synth: no library files for $build $top" >&2
    return 1
  fi

  echo "sta   $build $top"
  mkdir -p "$reports"
  rm -f "$reports"/sta_*.txt
  if ! LBP_RESULTS_DIR="$results" LBP_REPORTS_DIR="$reports" LBP_TOP="$top" \
      LBP_LIB_FILES="$lib_files" LBP_SDC_FILE="$repo/syn/constraint.sdc" \
      sta -no_init -no_splash -exit syn/sta.tcl > "$log.sta.log" 2>&1; then
    echo "run_synth: timing of $build $top failed, see $log.sta.log" >&2
    return 1
  fi

  # A unit of lbp_top has no path from an input port to an output port
  # (syn/port_paths.tcl). The reset is timed here, as in make pnr, so that
  # the search from rst_n sees its paths.
  if [[ " $(echo $units) " == *" $top "* ]]; then
    if ! DESIGN_NAME="$top" LBP_TIME_RESETS=1 \
        LBP_RESULTS_DIR="$results" LBP_REPORTS_DIR="$reports" LBP_TOP="$top" \
        LBP_NETLIST=1_2_yosys.v LBP_LIB_FILES="$lib_files" LBP_PORT_PATHS=unit \
        LBP_SDC_FILE="$repo/syn/constraint.sdc" \
        sta -no_init -no_splash -exit syn/port_paths.tcl > "$log.ports.log" 2>&1; then
      echo "run_synth: port paths of $build $top failed, see $log.ports.log" >&2
      return 1
    fi
  fi
}
export -f run_one
export repo units

mkdir -p "$repo/build/syn"
if ! printf '%s\n' "${runs[@]}" | xargs -P "${SYNTH_JOBS:-1}" -I{} bash -c 'run_one {}'; then
  echo "run_synth: at least one run failed" >&2
  exit 1
fi

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------
report_args=()
for index in "${!runs[@]}"; do
  build=${runs[$index]%%:*}
  top=${runs[$index]#*:}
  base="asap7/lbp_${build}_${top}/base"
  report_args+=("$build:$top:$repo/build/syn/$build/reports/$base:$repo/build/syn/$build/results/$base${parts[$index]}")
done
python3 syn/report.py "${report_args[@]}" | tee "$repo/build/syn/summary.txt"
exit "${PIPESTATUS[0]}"
