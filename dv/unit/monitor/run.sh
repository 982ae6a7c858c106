#!/usr/bin/env bash
# Monitor testbench at the reduced and full sizes, and the slice's error event
# merge: dv/unit/monitor/run.sh [seed]
set -uo pipefail
cd "$(dirname "$0")/../../.."

seed=${1:-1}
out=${BUILD:-build}/unit/monitor
mkdir -p "$out"

sources=(
  -Irtl/common
  rtl/pkg/smn_pkg.sv
  rtl/pkg/smn_slice_pkg.sv
  rtl/pkg/smn_reg_pkg.sv
  rtl/common/smn_lowest_one.sv
  -f rtl/monitor/monitor.f
  rtl/slice/smn_victim_sel.sv
  formal/smn_monitor_errors_check.sv
  dv/unit/monitor/tb_monitor.sv
)

# Name, slices, sets
builds=(
  "reduced 4 256"
  "full 16 2048"
)

for build in "${builds[@]}"; do
  read -r name slices sets <<<"$build"
  (
    timeout 300 tools/sim.sh "${sources[@]}" --top tb_monitor --seed "$seed" \
      -G "NUM_SLICES=$slices" -G "SETS=$sets" >"$out/$name.log" 2>&1
    echo $? >"$out/$name.rc"
  ) &
done
(
  timeout 300 tools/sim.sh -Irtl/common rtl/pkg/smn_pkg.sv rtl/common/smn_fifo.sv \
    rtl/common/smn_rr_arb.sv rtl/common/smn_onehot_mux.sv rtl/slice/smn_event_merge.sv \
    formal/smn_fifo_check.sv formal/smn_rr_arb_check.sv dv/unit/monitor/tb_event_merge.sv \
    --top tb_event_merge --seed "$seed" >"$out/merge.log" 2>&1
  echo $? >"$out/merge.rc"
) &
wait

passed=0
failed=0
for build in "${builds[@]}"; do
  read -r name slices sets <<<"$build"
  log="$out/$name.log"
  rc=$(cat "$out/$name.rc" 2>/dev/null || echo 1)
  while read -r _ test result _; do
    if [ "$result" = "PASS" ]; then
      echo "$name $test: passed"
      passed=$((passed + 1))
    else
      echo "$name $test: FAILED, see $log"
      failed=$((failed + 1))
    fi
  done < <(grep -E "^TEST [a-z_]+ (PASS|FAIL)" "$log")
  if [ "$rc" != "0" ] || ! grep -q "^tb_monitor PASSED" "$log"; then
    echo "$name: run did not finish cleanly (exit $rc), see $log"
    grep -E "ERROR|assertion|rror:" "$log" | head -5 | sed "s/^/  /"
    failed=$((failed + 1))
  fi
done

log="$out/merge.log"
rc=$(cat "$out/merge.rc" 2>/dev/null || echo 1)
while read -r _ test result _; do
  if [ "$result" = "PASS" ]; then
    echo "merge $test: passed"
    passed=$((passed + 1))
  else
    echo "merge $test: FAILED, see $log"
    failed=$((failed + 1))
  fi
done < <(grep -E "^TEST [a-z_]+ (PASS|FAIL)" "$log")
if [ "$rc" != "0" ] || ! grep -q "^tb_event_merge PASSED" "$log"; then
  echo "merge: run did not finish cleanly (exit $rc), see $log"
  grep -E "ERROR|assertion|rror:" "$log" | head -5 | sed "s/^/  /"
  failed=$((failed + 1))
fi

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
