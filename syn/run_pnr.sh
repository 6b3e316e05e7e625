#!/usr/bin/env bash
# ============================================================================
# run_pnr.sh : ORFS placement and routing of the layout runs
# ============================================================================
# Usage: syn/run_pnr.sh [RUN ...], where a run is BUILD:TOP, for example
# small:lbp_loader or reduced:lbp_vpu. Without arguments every run of
# PNR_RUNS_DEFAULT is made, one after another. Each run goes from
# synthesis to the final report in build/pnr/BUILD, and the summary of
# syn/pnr_report.py is written to build/pnr/summary.txt. PNR_CORES sets
# the flow's NUM_CORES (default 3). With PNR_STEP=ports each run stops
# after its port-path check, and no summary is written.

set -euo pipefail
cd "$(dirname "$0")/.."
repo=$(pwd)

if [[ -z "${FLOW_HOME:-}" || ! -f "$FLOW_HOME/Makefile" ]]; then
  echo "run_pnr: FLOW_HOME does not point to an OpenROAD flow" >&2
  exit 1
fi
for tool in yosys openroad sta python3; do
  if ! command -v "$tool" > /dev/null; then
    echo "run_pnr: $tool not found" >&2
    exit 1
  fi
done

# The small build unit by unit, smallest first. lbp_vpu is laid out by its
# submodules, because its 64-position sweep alone has about 97,000 cells at
# any size. The posterior plane runs at the reduced size.
PNR_RUNS_DEFAULT="small:lbp_sol_select small:lbp_loader small:lbp_sched small:lbp_host
  small:lbp_vpu_out_queue small:lbp_vpu_rx_slot small:lbp_vpu_wx_bank
  small:lbp_vpu_sweep_position reduced:lbp_vpu_plane
  small:lbp_synd_check small:lbp_commit small:lbp_ingest small:lbp_cnp_array
  small:lbp_edge_mem small:lbp_ctx_store small:lbp_leg_ctrl"

runs=("$@")
if [[ ${#runs[@]} -eq 0 ]]; then
  read -r -a runs <<< "$(echo $PNR_RUNS_DEFAULT)"
fi

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------
# Each run is synthesized first, and syn/port_paths.tcl then reads its
# constraints into OpenSTA and, for a unit of lbp_top, lists every path from
# an input port to an output port. A run whose constraints do not read or
# that has a path not permitted is not laid out.
port_paths() {
  local build=$1 top=$2 work=$3 base=$4
  local flow_args=(-C "$FLOW_HOME" --no-print-directory
                   DESIGN_CONFIG="$repo/syn/config.mk" WORK_HOME="$work"
                   LBP_REPO="$repo" LBP_BUILD="$build" LBP_TOP="$top" LBP_FLOW=pnr)
  local name value mode=submodule
  local -A flow_var
  for name in LIB_FILES LBP_UNITS LBP_TIME_RESETS LBP_PORT_REFERENCE; do
    value=$(make -s "${flow_args[@]}" "print-$name" | sed -n "s/^$name: //p")
    if [[ -z "$value" ]]; then
      echo "run_pnr: $name is not set for $build $top"
      return 1
    fi
    flow_var[$name]=$value
  done
  for name in ${flow_var[LBP_UNITS]}; do
    if [[ "lbp_$name" == "$top" ]]; then
      mode=unit
    fi
  done
  mkdir -p "$work/reports/$base"
  DESIGN_NAME="$top" LBP_TIME_RESETS="${flow_var[LBP_TIME_RESETS]}" \
    LBP_PORT_REFERENCE="${flow_var[LBP_PORT_REFERENCE]}" \
    LBP_RESULTS_DIR="$work/results/$base" LBP_REPORTS_DIR="$work/reports/$base" \
    LBP_TOP="$top" LBP_NETLIST=1_2_yosys.v LBP_SDC_FILE="$repo/syn/constraint.sdc" \
    LBP_LIB_FILES="${flow_var[LIB_FILES]}" LBP_PORT_PATHS="$mode" \
    sta -no_init -no_splash -exit "$repo/syn/port_paths.tcl"
}

mkdir -p "$repo/build/pnr"
failed=0
report_args=()
for run in "${runs[@]}"; do
  build=${run%%:*}
  top=${run#*:}
  work="$repo/build/pnr/$build"
  base="asap7/lbp_${build}_${top}/base"
  log="$repo/build/pnr/${build}_${top}.log"
  flow=(make -C "$FLOW_HOME" --no-print-directory
        DESIGN_CONFIG="$repo/syn/config.mk" WORK_HOME="$work"
        LBP_REPO="$repo" LBP_BUILD="$build" LBP_TOP="$top" LBP_FLOW=pnr
        NUM_CORES="${PNR_CORES:-3}")

  echo "pnr $build $top ($(date -u +%H:%M))"
  if ! "${flow[@]}" synth > "$log" 2>&1; then
    echo "run_pnr: synthesis of $build $top failed, see $log" >&2
    failed=1
    continue
  fi
  if ! port_paths "$build" "$top" "$work" "$base" >> "$log" 2>&1; then
    echo "run_pnr: port paths of $build $top failed, see $log" >&2
    failed=1
    continue
  fi
  echo "port paths of $build $top passed"
  if [[ "${PNR_STEP:-}" == ports ]]; then
    continue
  fi
  if ! "${flow[@]}" finish >> "$log" 2>&1; then
    echo "run_pnr: layout of $build $top failed, see $log" >&2
    failed=1
    continue
  fi
  report_args+=("$build:$top:$work/reports/$base:$work/logs/$base")
done

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------
# Only the runs whose flow finished here are summarized, because a failed
# run can leave the reports of an earlier one
if [[ "${PNR_STEP:-}" == ports ]]; then
  exit $failed
fi
status=0
if [[ ${#report_args[@]} -gt 0 ]]; then
  python3 syn/pnr_report.py "${report_args[@]}" | tee "$repo/build/pnr/summary.txt"
  status=${PIPESTATUS[0]}
else
  : > "$repo/build/pnr/summary.txt"
fi
if [[ $failed -ne 0 || $status -ne 0 ]]; then
  exit 1
fi
