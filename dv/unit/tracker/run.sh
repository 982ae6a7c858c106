#!/usr/bin/env bash
# Directory decision, trackers and snoop engine: dv/unit/tracker/run.sh [seed]
set -uo pipefail
cd "$(dirname "$0")/../../.."

seed=${1:-1}
out=${BUILD:-build}/unit/tracker
mkdir -p "$out"
passed=0
failed=0

# name, pass line, then simulator arguments
run() {
  local name=$1 expect=$2
  shift 2
  local log="$out/$name.log"
  if tools/sim.sh -f dv/unit/tracker/files.f "$@" >"$log" 2>&1 && grep -q "$expect" "$log"; then
    echo "$name: passed"
    passed=$((passed + 1))
  else
    echo "$name: FAILED, see $log"
    grep -m 5 'ERROR' "$log" | sed "s/^/  /"
    failed=$((failed + 1))
  fi
}

run "dir_decide_$seed" "PASS tb_dir_decide" \
  dv/unit/tracker/tb_dir_decide.sv --top tb_dir_decide --seed "$seed"

# Eight trackers on three seeds, then the full 48 and an odd count
for offset in 0 1 2; do
  run "tracker_8_$((seed + offset))" "PASS tb_tracker" \
    dv/unit/tracker/tb_tracker.sv --top tb_tracker --seed $((seed + offset)) -GTRACKERS=8
done
run "tracker_48_$seed" "PASS tb_tracker" \
  dv/unit/tracker/tb_tracker.sv --top tb_tracker --seed "$seed" -GTRACKERS=48
run "tracker_5_$seed" "PASS tb_tracker" \
  dv/unit/tracker/tb_tracker.sv --top tb_tracker --seed "$seed" -GTRACKERS=5 -GPARALLEL=1500

# Snoop engine alone: fairness per core and the snoop timeout
for trackers in 8 48 5; do
  run "snoop_${trackers}_$seed" "PASS tb_snoop" \
    dv/unit/tracker/tb_snoop.sv --top tb_snoop --seed "$seed" -GTRACKERS=$trackers
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
