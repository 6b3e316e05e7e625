#!/usr/bin/env bash
# ============================================================================
# run_formal.sh : run every SymbiYosys task of dv/formal
# ============================================================================
#
# Usage: dv/formal/run_formal.sh [name ...]
# FORMAL_JOBS tasks run at once (3 by default), each cut at FORMAL_TIMEOUT
# seconds. Any status other than PASS fails the run.

set -uo pipefail

cd "$(dirname "${BASH_SOURCE[0]}")/../.."

jobs=${FORMAL_JOBS:-3}
limit=${FORMAL_TIMEOUT:-600}
out=build/formal

# Tools
missing=0
for tool in sby yosys yosys-smtbmc yosys-abc yices-smt2 bitwuzla; do
  if ! command -v "$tool" > /dev/null; then
    echo "FORMAL FAILED: $tool not found"
    missing=1
  fi
done
[[ $missing -eq 0 ]] || exit 1

# Task list: one line of "file task name" per task
names=("$@")
if [[ ${#names[@]} -eq 0 ]]; then
  for file in dv/formal/*.sby; do
    names+=("$(basename "$file" .sby)")
  done
fi

mkdir -p "$out"
list=$out/tasks.$$.txt
: > "$list"
for name in "${names[@]}"; do
  file=dv/formal/$name.sby
  if [[ ! -f $file ]]; then
    echo "FORMAL FAILED: $file not found"
    exit 1
  fi
  if ! tasks=$(sby --dumptasks "$file"); then
    echo "FORMAL FAILED: task list of $file"
    exit 1
  fi
  if [[ -z $tasks ]]; then
    echo "$name - $name" >> "$list"
  else
    for task in $tasks; do
      echo "$name $task ${name}_$task" >> "$list"
    done
  fi
done

# Longest first, from the times of the last run where known
sorted=$out/tasks.$$.sorted
while read -r file task name; do
  echo "$(cat "$out/$name.seconds" 2> /dev/null || echo 0) $file $task $name"
done < "$list" | sort -rn -s -k1,1 | cut -d' ' -f2- > "$sorted"

# Run
run_task() {
  local file=$1 task=$2 name=$3 start
  start=$(date +%s)
  rm -rf "${out:?}/$name" "$out/$name.log" "$out/$name.seconds"
  if [[ $task == - ]]; then task=; fi
  (cd dv/formal && timeout "$limit" sby -f -d "../../$out/$name" "$file.sby" $task) \
    > "$out/$name.log" 2>&1
  echo $(($(date +%s) - start)) > "$out/$name.seconds"
}
export -f run_task
export out limit

start=$(date +%s)
xargs -P "$jobs" -L 1 bash -c 'run_task "$@"' _ < "$sorted"

# Verdicts from each task's status file
fails=0
while read -r file task name; do
  status=
  if [[ -f $out/$name/status ]]; then
    read -r status _ < "$out/$name/status"
  fi
  seconds=$(cat "$out/$name.seconds" 2> /dev/null || echo "?")
  case $status in
    PASS) printf 'PASS     %-36s %4s s\n' "$name" "$seconds" ;;
    "")
      printf 'FAIL     %-36s %4s s  no status (time-out or crash), log %s\n' \
        "$name" "$seconds" "$out/$name.log"
      fails=1
      ;;
    *)
      printf 'FAIL     %-36s %4s s  status %s, log %s\n' "$name" "$seconds" "$status" \
        "$out/$name.log"
      grep -h 'failed assertion\|Assert failed' "$out/$name.log" | head -5
      fails=1
      ;;
  esac
done < "$list"

rm -f "$list" "$sorted"
echo "formal run took $(($(date +%s) - start)) s"
if [[ $fails -ne 0 ]]; then
  echo "FORMAL FAILED"
  exit 1
fi
echo "FORMAL PASSED"
