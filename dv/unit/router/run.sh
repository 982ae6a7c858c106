#!/usr/bin/env bash
# Router unit tests: each line is name, slices, agents, seed, test, cycles
set -u

root="$(cd "$(dirname "${BASH_SOURCE[0]}")/../../.." && pwd)"
work="${ROUTER_TB_WORK:-$(mktemp -d)}"
mkdir -p "$work"
cd "$root" || exit 1

if [ ! -x tools/sim.sh ]; then
  echo "tools/sim.sh not found"
  echo "0 passed, 1 failed"
  exit 1
fi

tests=(
  "random_4           4 17  1 random        4000"
  "random_16         16 17  2 random        4000"
  "reset_4            4 17  3 reset         3000"
  "reset_16          16 17  4 reset         3000"
  "latency_4          4 17  5 latency       100"
  "latency_16        16 17  6 latency       100"
  "saturate_req      16 17  7 saturate_req  10000"
  "saturate_rdat     16 17  8 saturate_rdat 10000"
  "stall_4            4 17  9 stall         4000"
  "stall_16          16 17 10 stall         4000"
  "random_4x4         4  4 11 random        4000"
  "reset_4x4          4  4 12 reset         3000"
  "latency_4x4        4  4 13 latency       100"
  "stall_4x4          4  4 14 stall         4000"
  "saturate_req_4x4   4  4 15 saturate_req  10000"
  "saturate_rdat_4x4  4  4 16 saturate_rdat 10000"
  "late_join_16      16 17 17 late_join     2000"
  "late_join_4x4      4  4 18 late_join     2000"
  "missing_4          4 17 19 missing       3000"
  "missing_4x4        4  4 20 missing       3000"
  "slice_fifo_4       4 17 21 slice_fifo    1000"
  "slice_fifo_16     16 17 22 slice_fifo    1000"
  "slice_fifo_4x4     4  4 23 slice_fifo    1000"
  "slice_cap_4        4 17 24 slice_cap     1000"
  "slice_cap_4x4      4  4 25 slice_cap     1000"
  "slice_stream_4     4 17 26 slice_stream  1000"
  "slice_stream_4x4   4  4 27 slice_stream  1000"
  "slice_rate_4       4 17 28 slice_rate    4000"
  "rdat_pending_4     4 17 29 rdat_pending  1000"
  "rdat_pending_16   16 17 30 rdat_pending  1000"
  "rdat_pending_4x4   4  4 31 rdat_pending  1000"
)

run_one() {
  local name=$1 slices=$2 agents=$3 seed=$4 test=$5 cycles=$6
  timeout 300 tools/sim.sh -Irtl/common -f dv/unit/router/router_tb.f --top tb_router \
    --seed "$seed" -G "NUM_SLICES=$slices" -G "NUM_AGENTS=$agents" "+TEST=$test" "+CYCLES=$cycles" \
    > "$work/$name.log" 2>&1
  echo $? > "$work/$name.rc"
}

# ROUTER_TB_JOBS caps the runs at once on a shared machine
jobs="${ROUTER_TB_JOBS:-${#tests[@]}}"
for line in "${tests[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  # shellcheck disable=SC2086
  run_one $line &
done
wait

passed=0
failed=0
for line in "${tests[@]}"; do
  read -r name slices agents seed test cycles <<< "$line"
  rc=$(cat "$work/$name.rc" 2> /dev/null || echo 1)
  grep -E "saturation|latency,|Delivered|Stall at|Missing slices|Slice FIFO|Slice cap|Slice stream|Slice rate|RDAT pending" "$work/$name.log" | sed "s/^/  $name: /"
  if [ "$rc" = "0" ] && grep -q "^TEST $test PASS" "$work/$name.log"; then
    echo "PASS $name"
    passed=$((passed + 1))
  else
    echo "FAIL $name (log $work/$name.log)"
    grep -E "ERROR|FATAL|assertion" "$work/$name.log" | head -5 | sed "s/^/  /"
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
