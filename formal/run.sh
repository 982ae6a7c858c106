#!/usr/bin/env bash
# Run every proof of this folder and fail unless each of its tasks passes: formal/run.sh [build]
set -uo pipefail
root=$(realpath "$(dirname "$0")/..")
out=$(realpath -m "${1:-build}")/formal
# Wall-clock limit per task. CI runs the proofs beside the simulations, where
# the tracker proof has taken close to ten minutes; a task past it fails.
limit=${FORMAL_LIMIT:-1800}
jobs=${FORMAL_JOBS:-4}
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

# Every task on its own, the longest of the last run first
failed=0
list="$out/tasks.txt"
: >"$list"
for sby in *.sby "$out"/row*_equiv.src/row*_equiv.sby; do
  [ -e "$sby" ] || continue
  proof=$(basename "${sby%.sby}")
  tasks=$(sed -n '/^\[tasks\]/,/^\[options\]/p' "$sby" | awk 'NF && $1 !~ /^\[/ {print $1}')
  if [ -z "$tasks" ]; then
    echo "$proof: no tasks found"
    failed=$((failed + 1))
  fi
  for task in $tasks; do
    seconds=$(awk -v name="${proof}_$task" '$1 == name {print $2}' "$out/times.txt" 2>/dev/null)
    echo "${seconds:-100000} $sby $proof $task" >>"$list"
  done
done

# Under make -jN the script shares make's jobserver: it holds one slot of its own,
# and every further task at once needs a token, handed back when no task needs it.
fifo=$(sed -n 's/.*--jobserver-auth=fifo:\([^ ]*\).*/\1/p' <<<"${MAKEFLAGS:-}")
tokens=""
if [ -n "$fifo" ] && [ -p "$fifo" ]; then
  exec 3<>"$fifo"
else
  fifo=""
fi

give_back() {
  while [ "${#tokens}" -gt "$1" ]; do
    printf '%s' "${tokens:0:1}" >&3
    tokens=${tokens:1}
  done
}

wait_for_slot() {
  local running token
  while :; do
    running=$(jobs -rp | wc -l)
    if [ "$running" -ge "$jobs" ]; then
      wait -n
      continue
    fi
    if [ -z "$fifo" ]; then
      return
    fi
    give_back "$running"
    if [ "${#tokens}" -ge "$running" ]; then
      return
    fi
    if IFS= read -r -n 1 -t 1 token <&3; then
      tokens+=$token
    fi
  done
}

sort -rn -o "$list" "$list"
while read -r _ sby proof task; do
  wait_for_slot
  # A workdir of its own for every task, because tasks that share a prefix share one status
  # database and fail when they write it at the same time
  rm -rf "$out/${proof}_$task"
  (cd "$(dirname "$sby")" && timeout "$limit" sby -f -d "$out/${proof}_$task" "$(basename "$sby")" "$task") \
    >"$out/${proof}_$task.log" 2>&1 &
done <"$list"

# Hand back each token as its task ends, so the other steps get the core at once
while [ "$(jobs -rp | wc -l)" -gt 0 ]; do
  wait -n
  if [ -n "$fifo" ]; then
    running=$(jobs -rp | wc -l)
    give_back $((running > 0 ? running - 1 : 0))
  fi
done
wait
if [ -n "$fifo" ]; then
  give_back 0
fi

: >"$out/times.txt.new"
while read -r _ sby proof task; do
  dir="$out/${proof}_$task"
  status=$(awk '{print $1}' "$dir/status" 2>/dev/null)
  seconds=$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\))$/\1/p' "$dir/logfile.txt" 2>/dev/null | tail -1)
  echo "${proof}_$task ${seconds:-100000}" >>"$out/times.txt.new"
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
done < <(sort -k3,3 -k4,4 "$list")
mv "$out/times.txt.new" "$out/times.txt"

echo "$failed failed"
[ "$failed" -eq 0 ]
