#!/usr/bin/env bash
# Stash unit: dv/unit/stash/run.sh [seed]
set -uo pipefail
cd "$(dirname "$0")/../../.."

seed=${1:-1}
out=${BUILD:-build}/unit/stash
mkdir -p "$out"
passed=0
failed=0

# name, then simulator arguments
run() {
  local name=$1
  shift
  local log="$out/$name.log"
  if tools/sim.sh -f dv/unit/stash/files.f dv/unit/stash/tb_stash.sv --top tb_stash "$@" \
      >"$log" 2>&1 && grep -q "PASS tb_stash" "$log"; then
    echo "$name: passed"
    passed=$((passed + 1))
  else
    echo "$name: FAILED, see $log"
    grep -m 5 'ERROR' "$log" | sed "s/^/  /"
    failed=$((failed + 1))
  fi
}

# Eight offers on two seeds, then the full 48, an odd count and a timeout of 1
for offset in 0 1; do
  run "stash_8_$((seed + offset))" --seed $((seed + offset)) -GTRACKERS=8
done
run "stash_48_$seed" --seed "$seed" -GTRACKERS=48
run "stash_5_$seed" --seed "$seed" -GTRACKERS=5 -GOFFERS=1000
run "stash_timeout1_$seed" --seed "$seed" -GTRACKERS=8 -GTIMEOUT=1 -GOFFERS=1000

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
