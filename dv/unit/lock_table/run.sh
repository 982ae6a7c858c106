#!/usr/bin/env bash
# Lock table and slice arbiter unit tests
set -uo pipefail
cd "$(dirname "$0")/../../.."

sim=tools/sim.sh
files=(+define+SMN_RAM_FLAT -Irtl/common rtl/pkg/smn_pkg.sv rtl/pkg/smn_slice_pkg.sv
       rtl/pkg/smn_lock_pkg.sv rtl/pkg/smn_arb_pkg.sv
       rtl/common/smn_lowest_one.sv rtl/common/smn_onehot_mux.sv rtl/common/smn_fifo.sv
       rtl/common/smn_ram_1r1w.sv
       -f rtl/slice/arb.f rtl/slice/smn_wb_axi.sv)
log=$(mktemp)
trap 'rm -f "$log"' EXIT
passed=0
failed=0

# name, testbench top, then simulator arguments
run() {
  local name=$1 top=$2
  shift 2
  if "$sim" "${files[@]}" "dv/unit/lock_table/$top.sv" --top "$top" "$@" >"$log" 2>&1; then
    status=0
  else
    status=1
  fi
  grep -E '^(TEST|ERROR|  )' "$log" | sed "s/^/[$name] /"
  local p f
  p=$(grep -c '^TEST .* PASS' "$log")
  f=$(grep -c '^TEST .* FAIL' "$log")
  passed=$((passed + p))
  failed=$((failed + f))
  # A crash, a failed assertion or a missing summary fails the run
  if [ "$status" -ne 0 ] || ! grep -q ': [0-9]* passed, [0-9]* failed' "$log"; then
    if [ "$f" -eq 0 ]; then
      failed=$((failed + 1))
    fi
    echo "[$name] simulation failed (exit $status)"
    tail -5 "$log" | sed "s/^/[$name] /"
  fi
}

run lock_table tb_lock_table --seed 1 +test=all +cycles=20000
for seed in 2 3 4; do
  run "lock_table_seed$seed" tb_lock_table --seed "$seed" +test=random +cycles=20000
done
run slice_arb tb_slice_arb --seed 1 +test=all
run slice_arb_reduced tb_slice_arb --seed 2 -G NUM_SLICES=4 -G SETS=256 +test=all

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
