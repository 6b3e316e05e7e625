#!/usr/bin/env bash
# ============================================================================
# run_mutants.sh : apply each listed mutant to a copy and run its test
# ============================================================================
# The mutants in mutants.csv are deliberate test bugs. Each is applied to a
# copy of the repository under build/mutants/, never to the tree itself.
# A mutant is killed when its test fails after a clean build. A build error
# is reported as such and counts as no kill. A survivor fails the run unless
# eqy proves its module equivalent ("Proved equivalent by eqy" in the waiver
# column) or the waiver column gives a reason, for at most two rows.

set -u
cd "$(dirname "$0")/../.."

# Mutants build with the flags of make test, coverage included, and share
# its ccache folder, so that only the objects of the mutated file compile
export CCACHE_DIR=${CCACHE_DIR:-$PWD/build/ccache}
out=build/mutants
rm -rf "$out"
mkdir -p "$out"

python3 dv/mutants/apply.py prepare "$out" || exit 1
command -v ccache > /dev/null && ccache --zero-stats > /dev/null

run_mutant() {
  local dir=$1 id test
  id=$(basename "$dir")
  test=$(cat "$dir/.mutant_test")
  if ! (cd "$dir" && bash dv/scripts/run_unit.sh "$test" baseline > ../$id.log 2>&1); then
    if grep -q "TEST FAILED: build of" "build/mutants/$id.log"; then
      echo "$id build_error" >> build/mutants/status.txt
    else
      echo "$id killed" >> build/mutants/status.txt
    fi
  else
    echo "$id survived" >> build/mutants/status.txt
  fi
  rm -rf "$dir/build"
}
export -f run_mutant
: > "$out/status.txt"
memory_jobs=$(awk '/^MemAvailable:/ {print int($2 / 1500000)}' /proc/meminfo)
jobs=$(nproc)
[[ $memory_jobs -ge $jobs ]] || jobs=$((memory_jobs > 0 ? memory_jobs : 1))
ls -d "$out"/M* | xargs -P "${LBP_JOBS:-$jobs}" -I{} bash -c 'run_mutant {}'

python3 dv/mutants/apply.py report "$out"
status=$?
command -v ccache > /dev/null && ccache --show-stats | grep -E '^ *(Hits|Misses):' | head -2
echo "make mutants took $SECONDS s"
exit $status
