#!/usr/bin/env bash
# ============================================================================
# run_pnr.sh : ORFS placement and routing of the layout runs
# ============================================================================
# Usage: syn/run_pnr.sh [RUN ...], where a run is BUILD:TOP, for example
# small:lbp_loader or reduced:lbp_vpu. Without arguments every run of
# PNR_RUNS_DEFAULT is made, one after another. Each run goes from
# synthesis to the final report in build/pnr/BUILD, and the summary of
# syn/pnr_report.py is written to build/pnr/summary.txt. PNR_CORES sets
# the flow's NUM_CORES (default 3).

set -euo pipefail
cd "$(dirname "$0")/.."
repo=$(pwd)

if [[ -z "${FLOW_HOME:-}" || ! -f "$FLOW_HOME/Makefile" ]]; then
  echo "run_pnr: FLOW_HOME does not point to an OpenROAD flow" >&2
  exit 1
fi
for tool in yosys openroad python3; do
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
mkdir -p "$repo/build/pnr"
failed=0
report_args=()
for run in "${runs[@]}"; do
  build=${run%%:*}
  top=${run#*:}
  work="$repo/build/pnr/$build"
  base="asap7/lbp_${build}_${top}/base"
  log="$repo/build/pnr/${build}_${top}.log"

  echo "pnr $build $top ($(date -u +%H:%M))"
  if ! make -C "$FLOW_HOME" --no-print-directory \
      DESIGN_CONFIG="$repo/syn/config.mk" WORK_HOME="$work" \
      LBP_REPO="$repo" LBP_BUILD="$build" LBP_TOP="$top" LBP_FLOW=pnr \
      NUM_CORES="${PNR_CORES:-3}" finish > "$log" 2>&1; then
    echo "run_pnr: layout of $build $top failed, see $log" >&2
    failed=1
  fi
  report_args+=("$build:$top:$work/reports/$base:$work/logs/$base")
done

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------
# A failed run has missing reports, so the summary fails on it too
python3 syn/pnr_report.py "${report_args[@]}" | tee "$repo/build/pnr/summary.txt"
status=${PIPESTATUS[0]}
if [[ $failed -ne 0 || $status -ne 0 ]]; then
  exit 1
fi
