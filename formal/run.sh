#!/usr/bin/env bash
# Run every proof of this folder and fail unless each of its tasks passes: formal/run.sh [build]
set -uo pipefail
out=$(realpath -m "${1:-build}")/formal
cd "$(dirname "$0")"
mkdir -p "$out"

failed=0
for sby in *.sby; do
  proof=${sby%.sby}
  rm -rf "$out/$proof" "$out/${proof}"_*
  timeout 240 sby -f "$sby" --prefix "$out/$proof" >"$out/$proof.log" 2>&1
  tasks=$(sed -n '/^\[tasks\]/,/^\[options\]/p' "$sby" | awk 'NF && $1 !~ /^\[/ {print $1}')
  if [ -z "$tasks" ]; then
    echo "$proof: no tasks found"
    failed=$((failed + 1))
  fi
  for task in $tasks; do
    dir="$out/${proof}_$task"
    status=$(awk '{print $1}' "$dir/status" 2>/dev/null)
    seconds=$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\))$/\1/p' "$dir/logfile.txt" 2>/dev/null | tail -1)
    echo "$proof $task: ${status:-NO RESULT} (${seconds:-?} s)"
    if [ "$status" != "PASS" ]; then
      failed=$((failed + 1))
    fi
  done
done

echo "$failed failed"
[ "$failed" -eq 0 ]
