#!/usr/bin/env bash
# One block of make pnr: gatesyn, the flow on laypnr, corner timing, eqcheck
set -uo pipefail

for name in PNR_BLOCK PNR_TOP PNR_OUT PNR_CONFIG_DIR PNR_CELL_LIBS FLOW_HOME; do
  if [ -z "${!name:-}" ]; then
    echo "pnr_block.sh: $name is not set" >&2
    exit 3
  fi
done
root=$(pwd -P)
out=$(realpath -m "$PNR_OUT")
config=$root/$PNR_CONFIG_DIR
cores=${PNR_CORES:-3}
libs=($PNR_CELL_LIBS ${PNR_MACRO_LIBS:-})
steps=$out/steps.txt

record() {
  echo "$1 $2" >> "$steps"
}

# With PNR_RESUME=1 a run that was stopped keeps its netlist and the flow
# goes on from its last finished stage. The flow's make would redo every
# stage after a new copy of the netlist, so the copy is marked as old.
flow_keep=()
if [ "${PNR_RESUME:-0}" = 1 ] && grep -qx "synthesis 0" "$steps" 2>/dev/null; then
  echo "synthesis 0" > "$steps"
  rm -rf "$out/equivalence" "$out/signoff.txt"
  for kept in "$out"/flow/results/*/*/base/1_2_yosys.v "$out"/flow/results/*/*/base/1_2_yosys.sdc; do
    [ -e "$kept" ] && flow_keep+=(-o "$kept")
  done
else
  rm -rf "$out"
  mkdir -p "$out/synth"
  : > "$steps"
  synthesize=1
fi

# Synthesis
args=(--top "$PNR_TOP" --reset rst_ni --same-polarity --threads "$cores")
for parameter in ${PNR_PARAMS:-}; do
  args+=(-G "$parameter")
done
for library in "${libs[@]}"; do
  args+=(--lib "$library")
done
for pattern in ${PNR_DONT_USE:-}; do
  args+=(--dont-use "$pattern")
done
# A block's synthesis.sdc adds constraints for synthesis alone, such as a
# margin between registers. The flow and signoff never read it.
sdc=(--sdc "$config/$PNR_BLOCK/constraint.sdc")
if [ -e "$config/$PNR_BLOCK/synthesis.sdc" ]; then
  sdc+=(--sdc "$config/$PNR_BLOCK/synthesis.sdc")
fi
if [ -n "${synthesize:-}" ]; then
  gatesyn "${args[@]}" "${sdc[@]}" \
    --stages "$out/synth/stages" -o "$out/synth/netlist.v" \
    -f rtl/smn_llc.f -f rtl/common/macros/macros.f > "$out/synth/synth.log" 2>&1
  status=$?
  record synthesis $status
  if [ $status -ne 0 ]; then
    tail -n 20 "$out/synth/synth.log"
    exit 1
  fi
fi

# Layout by the stock flow, with laypnr in place of openroad. A block's
# config.mk may hook routed_repair.tcl in after detailed routing.
flow=(make -f "$FLOW_HOME/Makefile"
  DESIGN_CONFIG="$config/$PNR_BLOCK/config.mk"
  PNR_CONFIG_DIR="$config"
  WORK_HOME="$out/flow"
  SYNTH_NETLIST_FILES="$out/synth/netlist.v"
  PNR_ROUTED_REPAIR_TCL="$root/tools/routed_repair.tcl"
  OPENROAD_EXE="$(command -v laypnr)"
  NUM_CORES="$cores")
"${flow[@]}" "${flow_keep[@]}" ${PNR_STOP:-} >> "$out/flow.log" 2>&1
status=$?
record layout $status
if [ $status -ne 0 ]; then
  tail -n 30 "$out/flow.log"
  exit 1
fi

# With PNR_STOP set to one of the flow's targets (floorplan, place, cts, grt)
# the run ends there, for a look at congestion before the whole layout. The
# steps file then has no signoff or equivalence line, so the figures fail.
if [ -n "${PNR_STOP:-}" ]; then
  echo "pnr_block.sh: stopped after the flow's $PNR_STOP target"
  exit 1
fi

# Slack at each corner and unrouted nets. The flow's shell runs with
# pipefail, so a laypnr failure behind its tee still fails make, and the
# exit code of laypnr itself is taken from make's error line. Under make pnr
# that line reads make[1] rather than make, so the level is optional.
"${flow[@]}" run RUN_SCRIPT="$config/signoff.tcl" SIGNOFF_REPORT="$out/signoff.txt" \
  > "$out/signoff.log" 2>&1
status=$?
if [ $status -ne 0 ]; then
  code=$(sed -n 's/^make\(\[[0-9]*\]\)\{0,1\}: \*\*\* \[.*\] Error \([0-9]*\)$/\2/p' "$out/signoff.log" | tail -n 1)
  status=${code:-$status}
  tail -n 10 "$out/signoff.log"
elif [ ! -s "$out/signoff.txt" ]; then
  status=no-report
fi
record signoff $status
results=$(ls -d "$out"/flow/results/*/*/base 2>/dev/null | head -n 1)

# Equivalence of the routed netlist with the RTL, macros as boxes. eqcheck
# refuses inputs in its working folder, so they go one folder below.
equivalence=$out/equivalence
mkdir -p "$equivalence/in"
ref=(--top "$PNR_TOP")
for parameter in ${PNR_PARAMS:-}; do
  ref+=(-G "$parameter")
done
for library in "${libs[@]}"; do
  ref+=(--lib "$library")
done
gatesyn ref "${ref[@]}" -o "$equivalence/in/ref.v" --findings "$equivalence/in/findings.txt" \
  -f rtl/smn_llc.f > "$equivalence/ref.log" 2>&1
status=$?
if [ $status -ne 0 ] || [ -z "$results" ] || [ ! -s "$results/6_final.v" ]; then
  record equivalence "not-run-$status"
  exit 1
fi
cp "$results/6_final.v" "$equivalence/in/net.v"
cp -r "$out/synth/stages" "$equivalence/in/stages"
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$PNR_TOP'"
  echo "verilog_design2_top: '$PNR_TOP'"
  printf "liberty_files: [%s]\n" "$(printf "'%s', " "${libs[@]}" | sed 's/, $//')"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: ['clk_i']"
  echo "hints: ['in/stages']"
  echo "report_json: 'report.json'"
  echo "budget_wall_s: ${PNR_EQUIVALENCE_SECONDS:-3600}"
  echo "threads: $cores"
} > "$equivalence/job.yaml"
(cd "$equivalence" && eqcheck --config job.yaml > eqcheck.log 2>&1)
status=$?
record equivalence $status
tail -n 1 "$equivalence/eqcheck.log"

grep -qv " 0$" "$steps" && exit 1
exit 0
