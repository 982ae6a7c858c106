#!/usr/bin/env bash
# Run every proof of this folder and fail unless each of its tasks passes: formal/run.sh [build]
set -uo pipefail
root=$(realpath "$(dirname "$0")/..")
out=$(realpath -m "${1:-build}")/formal
limit=${FORMAL_LIMIT:-600}
cd "$(dirname "$0")"
mkdir -p "$out"

# Tasks known to fail, listed in dv/known_issues.txt as formal.PROOF_TASK
known=$(awk '$1 ~ /^formal\./ {sub(/^formal\./, "", $1); print $1}' "$root/dv/known_issues.txt")

# Mutant equivalence proofs: a rowN_*.sby.in template gets row N applied to a copy of its file
for template in row*_equiv.sby.in; do
  [ -e "$template" ] || continue
  row=${template#row}
  row=${row%%_*}
  proof=${template%.sby.in}
  mkdir -p "$out/$proof.src"
  file=$(awk -F'\t' -v row="$row" '$1 == row {print $3}' "$root/dv/mutants/mutants.tsv")
  mutant="$out/$proof.src/$(basename "${file%.sv}")_mutant.sv"
  if ! python3 mutant_copy.py "$row" "$mutant" >"$out/$proof.src/copy.log" 2>&1; then
    echo "$proof: row $row could not be applied"
    cat "$out/$proof.src/copy.log"
  fi
  sed -e "s#@ROOT@#$root#g" -e "s#@MUTANT@#$mutant#g" "$template" >"$out/$proof.src/$proof.sby"
done

failed=0
for sby in *.sby "$out"/row*_equiv.src/row*_equiv.sby; do
  [ -e "$sby" ] || continue
  proof=$(basename "${sby%.sby}")
  rm -rf "$out/$proof" "$out/${proof}"_*
  (cd "$(dirname "$sby")" && timeout "$limit" sby -f "$(basename "$sby")" --prefix "$out/$proof") \
    >"$out/$proof.log" 2>&1
  tasks=$(sed -n '/^\[tasks\]/,/^\[options\]/p' "$sby" | awk 'NF && $1 !~ /^\[/ {print $1}')
  if [ -z "$tasks" ]; then
    echo "$proof: no tasks found"
    failed=$((failed + 1))
  fi
  for task in $tasks; do
    dir="$out/${proof}_$task"
    status=$(awk '{print $1}' "$dir/status" 2>/dev/null)
    seconds=$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\))$/\1/p' "$dir/logfile.txt" 2>/dev/null | tail -1)
    line="$proof $task: ${status:-NO RESULT} (${seconds:-?} s)"
    if grep -qx "${proof}_$task" <<<"$known"; then
      if [ "$status" = "FAIL" ]; then
        echo "$line, known failure"
      else
        echo "$line, listed as a known failure but did not fail, remove it"
        failed=$((failed + 1))
      fi
    else
      echo "$line"
      if [ "$status" != "PASS" ]; then
        failed=$((failed + 1))
      fi
    fi
  done
done

echo "$failed failed"
[ "$failed" -eq 0 ]
