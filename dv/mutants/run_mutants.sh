#!/usr/bin/env bash
# ============================================================================
# run_mutants.sh : apply each listed mutant to a copy and run its test
# ============================================================================
# The mutants in mutants.csv are deliberate test bugs. Each is applied to a
# copy of the repository under build/mutants/, never to the tree itself.
# A mutant is killed when its test fails after a clean build. A build error
# is reported as such and counts as no kill. Survivors fail the run unless
# the table's waiver column gives a reason (at most two).

set -u
cd "$(dirname "$0")/../.."

# Mutant builds need no coverage data
export LBP_COVERAGE=0
out=build/mutants
rm -rf "$out"
mkdir -p "$out"

python3 dv/mutants/apply.py prepare "$out" || exit 1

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
ls -d "$out"/M* | xargs -P "${LBP_JOBS:-$(nproc)}" -I{} bash -c 'run_mutant {}'

python3 dv/mutants/apply.py report "$out"
