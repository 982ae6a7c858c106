#!/usr/bin/env bash
# Run the data array and writeback testbenches: dv/unit/data/run.sh [seed]
set -uo pipefail
cd "$(dirname "$0")/../../.."

seed=${1:-1}
out=${BUILD:-build}/unit/data
mkdir -p "$out"

passed=0
failed=0
for tb in tb_data_ctrl tb_wb_axi tb_scrub_walk; do
  log="$out/$tb.log"
  if tools/sim.sh -f dv/unit/data/files.f "dv/unit/data/$tb.sv" --top "$tb" --seed "$seed" >"$log" 2>&1 &&
    grep -q "^$tb PASSED" "$log"; then
    echo "$tb: passed"
    passed=$((passed + 1))
  else
    echo "$tb: FAILED, see $log"
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
