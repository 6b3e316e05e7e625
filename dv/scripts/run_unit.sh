#!/usr/bin/env bash
# ============================================================================
# run_unit.sh : build and run one unit testbench
# ============================================================================
#
# Usage: dv/scripts/run_unit.sh <test> [seed_name] [variant]
# The variant selects dv/unit/<test>/files_<variant>.f and builds into
# build/unit/<test>_<variant>/ (common_ram uses "macros"). The build carries
# line and user coverage, written to coverage/<seed_name>.dat in the build
# folder, unless LBP_COVERAGE=0. A unit with dv/unit/<test>/generate.sh has
# it run with the build folder and seed name before the testbench, which
# finds its inputs through +build_dir=.

set -euo pipefail

if [[ $# -lt 1 || $# -gt 3 ]]; then
  echo "usage: $0 <test> [seed_name] [variant]" >&2
  exit 2
fi

test_name=$1
seed_name=${2:-baseline}
variant=${3:-}

cd "$(dirname "${BASH_SOURCE[0]}")/../.."

file_list=dv/unit/$test_name/files.f
build_dir=build/unit/$test_name
if [[ -n $variant ]]; then
  file_list=dv/unit/$test_name/files_$variant.f
  build_dir=build/unit/${test_name}_$variant
fi

if [[ ! -f $file_list ]]; then
  echo "TEST FAILED: $file_list not found"
  exit 1
fi

mkdir -p "$build_dir"
log=$build_dir/$seed_name.log

coverage_flags=()
coverage_args=()
if [[ ${LBP_COVERAGE:-1} != 0 ]]; then
  coverage_flags=(--coverage-line --coverage-user dv/coverage/testbench.vlt)
  coverage_file=$build_dir/coverage/$seed_name.dat
  mkdir -p "$build_dir/coverage"
  rm -f "$coverage_file"
  touch "${coverage_file%.dat}.run"
  coverage_args=("+verilator+coverage+file+$coverage_file")
fi

# Build at -O0, because a unit run is short and its compile is not. C++
# objects go through ccache (CCACHE_DIR, by default build/ccache), so that
# other seeds and mutant copies reuse the objects of unchanged files.
make_flags="OPT_FAST=-O0"
if command -v ccache > /dev/null; then
  export CCACHE_DIR=${CCACHE_DIR:-$PWD/build/ccache} CCACHE_BASEDIR=$PWD CCACHE_NOHASHDIR=1
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
  make_flags+=" OBJCACHE=ccache"
fi
if ! verilator --binary --timing --assert -Wall -Wno-fatal "${coverage_flags[@]}" \
    --top-module "tb_$test_name" -Mdir "$build_dir/obj" -MAKEFLAGS "$make_flags" \
    -f "$file_list" > "$build_dir/build.log" 2>&1; then
  cat "$build_dir/build.log"
  echo "TEST FAILED: build of $test_name"
  exit 1
fi

# Inputs that a unit generates, written into the build folder for its run
generator=dv/unit/$test_name/generate.sh
if [[ -f $generator ]] &&
    ! bash "$generator" "$build_dir" "$seed_name" > "$build_dir/$seed_name.generate.log" 2>&1; then
  cat "$build_dir/$seed_name.generate.log"
  echo "TEST FAILED: inputs of $test_name"
  exit 1
fi

# Run
"$build_dir/obj/Vtb_$test_name" "+seed_name=$seed_name" "+build_dir=$build_dir" \
    "${coverage_args[@]}" > "$log" 2>&1 || true

if grep -q '^TEST PASSED' "$log" &&
    ! grep -qE 'TEST FAILED|%Error|%Fatal|Assertion failed' "$log"; then
  echo "PASS $test_name${variant:+ ($variant)} seed $seed_name"
  exit 0
fi

grep -E 'TEST FAILED|%Error|%Fatal|Assertion failed' "$log" | head -20 || true
echo "FAIL $test_name${variant:+ ($variant)} seed $seed_name, log $log"
exit 1
