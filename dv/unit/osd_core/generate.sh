#!/usr/bin/env bash
# ============================================================================
# generate.sh : local systems for the OSD core testbench
# ============================================================================
# Usage: generate.sh <build_dir> <seed_name>
# Writes <build_dir>/<seed_name>.vectors, the directed systems first and then
# random ones, each with its GF(2) reference results.

set -euo pipefail
cd "$(dirname "${BASH_SOURCE[0]}")/../../.."

build_dir=$1
seed_name=$2
out=$build_dir/$seed_name.vectors
count=${LBP_OSD_VECTORS:-150}

PYTHONPATH=. python3 dv/unit/osd_core/directed.py "$out.directed"
PYTHONPATH=. python3 -m dv.model.osd_vectors "$out.random" --count "$count" --seed "osd_core_$seed_name"
cat "$out.directed" "$out.random" > "$out"
rm -f "$out.directed" "$out.random"
