#!/usr/bin/env bash
# ============================================================================
# run_top.sh : build the top-level testbench and run one case
# ============================================================================
#
# Usage: dv/scripts/run_top.sh <case_dir> [small|large] [seed_name]
#        dv/scripts/run_top.sh --build-only [small|large]
# LBP_MAX_CYCLES overrides the cycle watchdog (default 2000000), and
# LBP_BUILD_JOBS the number of build jobs (default: every core). The build
# carries line and user coverage unless LBP_COVERAGE=0, and each run writes
# build/top_<build>/coverage/<case>.<seed_name>.dat.
# The log of a case under build/ is written beside the case directory, and
# the log of any other case under build/top_<build>/logs/. LBP_PORT_TRACE=DIR
# writes the trace of the lbp_top ports to DIR/<case>.<build>.<seed_name>.trace.

set -euo pipefail

usage() {
  echo "usage: $0 <case_dir> [small|large] [seed_name] | --build-only [small|large]" >&2
  exit 2
}

build_only=0
if [[ ${1:-} == --build-only ]]; then
  [[ $# -le 2 ]] || usage
  build_only=1
  build=${2:-small}
else
  [[ $# -ge 1 && $# -le 3 ]] || usage
  [[ -d $1 ]] || { echo "TEST FAILED: case directory $1 not found"; exit 1; }
  case_dir=$(cd "$1" && pwd)
  build=${2:-small}
  seed_name=${3:-baseline}
fi
[[ $build == small || $build == large ]] || usage

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
cd "$root"

file_list=dv/tb/files_$build.f
build_dir=build/top_$build
binary=$build_dir/obj/Vtb_top
max_cycles=${LBP_MAX_CYCLES:-2000000}
coverage_flags=()
[[ ${LBP_COVERAGE:-1} != 0 ]] && coverage_flags=(--coverage-line --coverage-user dv/coverage/testbench.vlt)

# The small testbench is compiled at -O1. Its build then takes about a
# quarter of the CPU time of the default -Os, and its cases run up to half
# as long again, which costs far less than the build saves. C++ objects go
# through ccache (CCACHE_DIR, by default build/ccache).
make_flags=
[[ $build == small ]] && make_flags="OPT_FAST=-O1"
if command -v ccache > /dev/null; then
  export CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache} CCACHE_BASEDIR=$root CCACHE_NOHASHDIR=1
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
  make_flags+=" OBJCACHE=ccache"
fi

# ----------------------------------------------------------------------------
# Build, once per change of the sources
# ----------------------------------------------------------------------------
# Parallel runs share one build, so the build holds a lock, and a failed
# build is not retried until a source changes. Unknown initial values are
# randomized (seeded per run below) so that state which reset does not cover
# shows up.
mkdir -p "$build_dir"
exec 9> "$build_dir/.lock"
flock 9
changed() {
  [[ -n $(find rtl dv/tb dv/checkers dv/coverage dv/scripts/run_top.sh -newer "$1" -type f -print -quit) ]]
}
failed_stamp=$build_dir/build.failed
flags_stamp=$build_dir/build.flags
flags="${coverage_flags[*]} $make_flags"
if [[ ! -f $flags_stamp || $(cat "$flags_stamp") != "$flags" ]]; then
  rm -f "$binary" "$failed_stamp"
fi
if [[ -f $failed_stamp ]] && ! changed "$failed_stamp"; then
  echo "TEST FAILED: build of the $build testbench failed before, log $build_dir/build.log"
  exit 1
fi
if [[ ! -x $binary ]] || changed "$binary"; then
  echo "building $build testbench in $build_dir"
  rm -f "$binary" "$failed_stamp"
  printf '%s' "$flags" > "$flags_stamp"
  make_args=()
  [[ -n $make_flags ]] && make_args=(-MAKEFLAGS "$make_flags")
  if ! verilator --binary --timing --assert -Wall -Wno-fatal "${coverage_flags[@]}" \
      --x-assign unique --x-initial unique -j "${LBP_BUILD_JOBS:-$(nproc)}" \
      --top-module tb_top -Mdir "$build_dir/obj" "${make_args[@]}" \
      -f "$file_list" > "$build_dir/build.log" 2>&1; then
    touch "$failed_stamp"
    tail -40 "$build_dir/build.log"
    echo "TEST FAILED: build of the $build testbench, log $build_dir/build.log"
    exit 1
  fi
fi
flock -u 9
[[ $build_only -eq 0 ]] || { echo "built $binary"; exit 0; }

# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------
case_name=$(basename "$case_dir")
if [[ $case_dir == "$root"/build/* ]]; then
  log=${case_dir}.$build.$seed_name.log
else
  relative=${case_dir#"$root"/}
  mkdir -p "$build_dir/logs"
  log=$build_dir/logs/${relative//\//_}.$seed_name.log
fi
random_seed=$(($(printf '%s' "$seed_name" | cksum | cut -d' ' -f1) % 2147483646 + 1))

# Coverage file, named after the case directory
coverage_args=()
if [[ ${#coverage_flags[@]} -gt 0 ]]; then
  if [[ $case_dir == "$root"/build/* ]]; then
    relative=${case_dir#"$root"/build/}
  else
    relative=${case_dir#"$root"/}
  fi
  coverage_file=$build_dir/coverage/${relative//\//_}.$seed_name.dat
  mkdir -p "$build_dir/coverage"
  rm -f "$coverage_file"
  touch "${coverage_file%.dat}.run"
  coverage_args=("+verilator+coverage+file+$coverage_file")
fi

# Port trace
trace_args=()
if [[ -n ${LBP_PORT_TRACE:-} ]]; then
  mkdir -p "$LBP_PORT_TRACE"
  trace_args=("+port_trace=$LBP_PORT_TRACE/$case_name.$build.$seed_name.trace")
fi

status=0
"$binary" "+case=$case_dir" "+seed_name=$seed_name" "+max_cycles=$max_cycles" \
  "+verilator+seed+$random_seed" "+verilator+rand+reset+2" "${coverage_args[@]}" \
  "${trace_args[@]}" > "$log" 2>&1 || status=$?

if [[ $status -eq 0 ]] && grep -q '^TEST PASSED' "$log" &&
    ! grep -qE 'TEST FAILED|%Error|%Fatal|Assertion failed' "$log"; then
  echo "PASS $case_name ($build, seed $seed_name)"
  exit 0
fi

grep -E 'TEST FAILED|%Error|%Fatal|Assertion failed' "$log" | head -20 || true
echo "FAIL $case_name ($build, seed $seed_name, exit $status), log $log"
exit 1
