#!/usr/bin/env bash
# Run the atomics unit testbench: dv/unit/atomic/run.sh [seed]
set -uo pipefail
cd "$(dirname "$0")/../../.."

seed=${1:-1}
out=${BUILD:-build}/unit/atomic
mkdir -p "$out"

log="$out/tb_atomic.log"
if tools/sim.sh -f dv/unit/atomic/files.f dv/unit/atomic/tb_atomic.sv --top tb_atomic --seed "$seed" \
  >"$log" 2>&1 && grep -q "^tb_atomic PASSED" "$log"; then
  echo "tb_atomic: passed"
  echo "1 passed, 0 failed"
else
  echo "tb_atomic: FAILED, see $log"
  grep -m 5 -i 'error' "$log" | sed "s/^/  /"
  echo "0 passed, 1 failed"
  exit 1
fi
