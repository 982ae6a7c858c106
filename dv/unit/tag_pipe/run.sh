#!/usr/bin/env bash
# Tag pipe, victim selector and common pieces: dv/unit/tag_pipe/run.sh [seed]
set -uo pipefail
cd "$(dirname "$0")/../../.."

seed=${1:-1}
out=${BUILD:-build}/unit/tag_pipe
mkdir -p "$out"
passed=0
failed=0

# name, pass line, then simulator arguments
run() {
  local name=$1 expect=$2
  shift 2
  local log="$out/$name.log"
  if tools/sim.sh --timescale 1ns/1ps -f dv/unit/tag_pipe/files.f "$@" >"$log" 2>&1 &&
    grep -q "$expect" "$log"; then
    echo "$name: passed"
    passed=$((passed + 1))
  else
    echo "$name: FAILED, see $log"
    grep -m 5 'ERROR' "$log" | sed "s/^/  /"
    failed=$((failed + 1))
  fi
}

# RAM wrappers with the macro models and with the flat model
run common "tb_common done" \
  dv/unit/tag_pipe/tb_common.sv --top tb_common --seed "$seed"
run common_flat "tb_common done" \
  -DSMN_RAM_FLAT dv/unit/tag_pipe/tb_common.sv --top tb_common --seed "$seed"

# Reduced and full-size slices
for offset in 0 1 2; do
  run "tag_pipe_reduced_$((seed + offset))" "tb_tag_pipe: PASS" \
    dv/unit/tag_pipe/tb_tag_pipe.sv --top tb_tag_pipe --seed $((seed + offset)) \
    -GNUM_SLICES=4 -GSETS=256 -GSLICE_INDEX=$(((seed + offset) % 4)) -GPASSES=8000
done
run "tag_pipe_full_$seed" "tb_tag_pipe: PASS" \
  dv/unit/tag_pipe/tb_tag_pipe.sv --top tb_tag_pipe --seed "$seed" \
  -GNUM_SLICES=16 -GSETS=2048 -GSLICE_INDEX=13 -GPASSES=8000

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
