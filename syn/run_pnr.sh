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

# The small build unit by unit, smallest first. lbp_vpu and lbp_osd are laid
# out by their submodules, because the detailed router needs more memory
# for either unit whole than a 24 GB machine has (README, Layout). The
# posterior plane runs at the reduced size.
PNR_RUNS_DEFAULT="small:lbp_sol_select small:lbp_loader small:lbp_sched small:lbp_host
  small:lbp_vpu_out_queue small:lbp_vpu_rx_slot small:lbp_vpu_wx_bank
  small:lbp_vpu_sweep_position reduced:lbp_vpu_plane
  small:lbp_osd_index small:lbp_osd_metric small:lbp_osd_collect small:lbp_osd_solve
  small:lbp_osd_eliminate small:lbp_osd_select
  small:lbp_synd_check small:lbp_commit small:lbp_ingest small:lbp_cnp_array
  small:lbp_edge_mem small:lbp_ctx_store small:lbp_leg_ctrl"

# Units laid out by their submodules, and those submodules
declare -A split_units=(
  [lbp_vpu]="lbp_vpu_out_queue lbp_vpu_rx_slot lbp_vpu_wx_bank lbp_vpu_sweep_position lbp_vpu_plane"
  [lbp_osd]="lbp_osd_index lbp_osd_metric lbp_osd_collect lbp_osd_solve lbp_osd_eliminate lbp_osd_select"
)

runs=("$@")
if [[ ${#runs[@]} -eq 0 ]]; then
  read -r -a runs <<< "$(echo $PNR_RUNS_DEFAULT)"

  # Every unit of lbp_top must have a run of its own in the default list,
  # or a run of each of its submodules listed above
  units=$(make -s -C "$FLOW_HOME" --no-print-directory DESIGN_CONFIG="$repo/syn/config.mk" \
            WORK_HOME="$repo/build/pnr/small" LBP_REPO="$repo" LBP_FLOW=pnr print-LBP_UNITS \
          | sed -n "s/^LBP_UNITS: //p")
  if [[ -z "$units" ]]; then
    echo "run_pnr: LBP_UNITS is not set" >&2
    exit 1
  fi
  tops=" ${runs[*]#*:} "
  uncovered=0
  for unit in $units; do
    needed="lbp_$unit"
    if [[ "$tops" != *" lbp_$unit "* && -n "${split_units[lbp_$unit]:-}" ]]; then
      needed=${split_units[lbp_$unit]}
    fi
    for top in $needed; do
      if [[ "$tops" != *" $top "* ]]; then
        echo "run_pnr: no default run lays out $top" >&2
        uncovered=1
      fi
    done
  done
  if [[ $uncovered -ne 0 ]]; then
    exit 1
  fi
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
rm -f "$repo/build/pnr/summary.txt"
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

  # The flow tracks the Verilog files but not the include files or
  # config.mk, so a run older than any of them starts again from synthesis
  netlist="$work/results/$base/1_2_yosys.v"
  sources=(rtl syn/config.mk syn/constraint.sdc syn/share_modules.tcl syn/ctx_store_macros.tcl)
  if [[ -f "$netlist" &&
        -n "$(find "${sources[@]}" -type f -newer "$netlist" -print -quit)" ]]; then
    rm -rf "$work/results/$base" "$work/logs/$base" "$work/reports/$base" "$work/objects/$base"
  fi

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

  # The final report is always made again. The flow keeps its log after a
  # failed attempt and would skip the step, leaving the figures and the
  # database of an earlier run.
  rm -f "$work/logs/$base/6_report.log" "$work/reports/$base/6_lbp_signoff.txt" \
        "$work/results/$base/6_final.odb"
  if ! "${flow[@]}" finish >> "$log" 2>&1; then
    echo "run_pnr: layout of $build $top failed, see $log" >&2
    failed=1
    continue
  fi
  if [[ ! -s "$work/results/$base/6_final.odb" ]]; then
    echo "run_pnr: layout of $build $top wrote no 6_final.odb" >&2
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
