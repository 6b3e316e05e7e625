#!/usr/bin/env bash
# ============================================================================
# run_case.sh : generate one top-level case and run it
# ============================================================================
# Usage: run_case.sh <case_name>[:layered] [small|large] [seed_name]
# A name with :layered generates the case with DEC_MODE.ORDER = 0 into
# build/cases/<case_name>.layered.

set -euo pipefail
cd "$(dirname "$0")/../.."
name=$1
build=${2:-small}
seed=${3:-baseline}
dir=build/cases/${name//:/.}

# A hand-written case is a committed directory; any other is generated
rm -rf "$dir"
mkdir -p "$(dirname "$dir")"
if [[ -f dv/tests/cases/$name/script.txt ]]; then
  cp -r "dv/tests/cases/$name" "$dir"
else
  mkdir -p "$dir"
  PYTHONPATH=. python3 -m dv.model.cases "$name" "$dir"
fi
bash dv/scripts/run_top.sh "$dir" "$build" "$seed"
