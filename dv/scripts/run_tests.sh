#!/usr/bin/env bash
# ============================================================================
# run_tests.sh : run unit, model and top-level tests, print a summary
# ============================================================================
# Usage: run_tests.sh [unit|model|top|all]
# Tests named in dv/tests/known_failing.txt are run and reported, but their
# failure does not fail the run. Every other failure does. LBP_JOBS sets
# the number of tests run at once and LBP_BUILD_JOBS the compile jobs of
# each top-level build (default for both: every core, at most one per
# 1.5 GB of available memory).

set -u
cd "$(dirname "$0")/../.."
kind=${1:-all}
out=build/results
rm -rf "$out"
mkdir -p "$out/jobs"
count=0
start=$(date +%s)

memory_jobs=$(awk '/^MemAvailable:/ {print int($2 / 1500000)}' /proc/meminfo)
jobs=$(nproc)
[[ $memory_jobs -ge $jobs ]] || jobs=$((memory_jobs > 0 ? memory_jobs : 1))
jobs=${LBP_JOBS:-$jobs}
export LBP_BUILD_JOBS=${LBP_BUILD_JOBS:-$jobs}

# Cases that use the same table share one compile of it
export LBP_TABLE_CACHE=${LBP_TABLE_CACHE:-$PWD/build/tables}

# One job script per test: first line names it, the rest runs it
add_job() {
  count=$((count + 1))
  printf '# %s\n%s\n' "$1" "$2" > "$out/jobs/$(printf '%03d' $count).sh"
}

# Coverage data of earlier runs is removed, so make coverage reads only this
# run's files
[[ $kind == all || $kind == unit ]] && rm -rf build/unit/*/coverage
[[ $kind == all || $kind == top ]] && rm -rf build/top_*/coverage

if [[ $kind == all || $kind == unit ]]; then
  # Seeds of one test run in turn because they share one build folder
  for dir in dv/unit/*/; do
    test=$(basename "$dir")
    seeds=baseline
    [[ -f $dir/seeds.txt ]] && seeds=$(grep -v '^#' "$dir/seeds.txt" | xargs)
    # Variants (files_<name>.f) run only when variants.txt names them
    variants=base
    [[ -f $dir/variants.txt ]] && variants="base $(grep -v '^#' "$dir/variants.txt" | xargs)"
    for variant in $variants; do
      [[ $variant == base ]] && variant=
      add_job "unit/$test${variant:+_$variant}" \
        "for s in $seeds; do bash dv/scripts/run_unit.sh $test \$s $variant || exit 1; done"
    done
  done
fi

if [[ $kind == all || $kind == model ]]; then
  add_job "model/selftest" "PYTHONPATH=. python3 -m dv.model.selftest"
fi

if [[ $kind == all || $kind == top ]]; then
  # Top-level builds are shared. They start here, beside the unit tests,
  # and the build lock of run_top.sh holds every case until its build ends.
  builds=$(grep -v '^#' dv/tests/top_cases.txt | awk 'NF {print ($2 ? $2 : "small")}' | sort -u)
  for b in $builds; do
    (TIMEFORMAT='%R %U %S'
      { time bash dv/scripts/run_top.sh --build-only "$b" > "$out/build_top_$b.log" 2>&1; } \
        2> "$out/build_top_$b.time" || echo "top-level build $b failed, log $out/build_top_$b.log") &
  done
  sleep 1
  # The short performance runs of the Verification Plan, section 7, one job a code
  for code in random qc w32 hgp; do
    add_job "top/perf_short_$code" \
      "PYTHONPATH=. python3 -m dv.model.perf --form short --codes $code --out build/perf_$code"
  done
  while read -r name build seed; do
    [[ -z ${name:-} || $name == \#* ]] && continue
    add_job "top/$name" "bash dv/scripts/run_case.sh $name ${build:-small} ${seed:-baseline}"
  done < dv/tests/top_cases.txt
fi

if [[ $count -eq 0 ]]; then
  echo "runner error: no test listed"
  exit 1
fi

# Longest first, by the CPU seconds of each job in the last run
# (build/job_seconds.txt) or else in dv/tests/job_seconds.txt. A job in
# neither counts as 60 s. Top-level cases wait for their build in a slot,
# which costs nothing while the builds use every core.
seconds_of() {
  cat build/job_seconds.txt dv/tests/job_seconds.txt 2> /dev/null |
    awk -v name="$1" '$1 == name {print $2; found = 1; exit} END {if (!found) print 60}'
}
for file in "$out"/jobs/*.sh; do
  echo "$(seconds_of "$(head -1 "$file" | cut -c3-)") $file"
done | sort -rn -s -k1,1 | cut -d' ' -f2 > "$out/order.txt"

run_job() {
  local file=$1 name log status=PASS TIMEFORMAT='%R %U %S'
  name=$(head -1 "$file" | cut -c3-)
  log=build/results/$(echo "$name" | tr '/' '_').log
  { time bash "$file" > "$log" 2>&1; } 2> "$log.time" || status=FAIL
  echo "$status $name" >> build/results/status.txt
  tail -1 "$log.time" | awk -v name="$name" '{printf "%s %.0f %.0f\n", name, $2 + $3, $1}' \
    >> build/results/job_seconds.txt
}
export -f run_job
: > "$out/status.txt"
: > "$out/job_seconds.txt"
xargs -P "$jobs" -I{} bash -c 'run_job {}' < "$out/order.txt"
wait

known=$(grep -v '^#' dv/tests/known_failing.txt 2>/dev/null | awk 'NF {print $1}')
passed=0; failed=0; known_failed=0; total=0
while read -r status name; do
  total=$((total + 1))
  if [[ $status == PASS ]]; then
    passed=$((passed + 1))
  elif grep -qx "$name" <<< "$known"; then
    known_failed=$((known_failed + 1))
    echo "known issue, failing: $name"
  else
    failed=$((failed + 1))
    echo "FAILED: $name (log build/results/$(echo "$name" | tr '/' '_').log)"
  fi
done < <(sort -k2 "$out/status.txt")

if [[ $total -ne $count ]]; then
  echo "runner error: $count tests listed, $total reported"
  failed=$((failed + count - total))
fi
echo "known failing (listed in dv/tests/known_failing.txt): $known_failed"
echo "$passed passed, $((failed + known_failed)) failed"

# Job times: name, CPU seconds and wall seconds of each job
sort -k2,2rn "$out/job_seconds.txt" > build/job_seconds.txt
for file in "$out"/build_top_*.time; do
  [[ -f $file ]] || continue
  tail -1 "$file" | awk -v name="$(basename "$file" .time)" \
    '{printf "%s: CPU %.0f s, wall %.0f s\n", name, $2 + $3, $1}'
done
echo "longest jobs (CPU s, wall s):"
head -5 build/job_seconds.txt | sed 's/^/  /'
echo "make test took $(($(date +%s) - start)) s"
[[ $failed -eq 0 ]]
