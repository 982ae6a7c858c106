#!/usr/bin/env bash
# Worst paths between registers of a finished block layout, by laypnr
set -uo pipefail

for name in PNR_BLOCK PNR_OUT PNR_CONFIG_DIR FLOW_HOME; do
  if [ -z "${!name:-}" ]; then
    echo "pnr_paths.sh: $name is not set" >&2
    exit 3
  fi
done
root=$(pwd -P)
out=$(realpath -m "$PNR_OUT")
if [ ! -s "$out/synth/netlist.v" ] || ! ls "$out"/flow/results/*/*/base/6_final.odb > /dev/null 2>&1; then
  echo "pnr_paths.sh: no finished layout in $out" >&2
  exit 3
fi

rm -f "$out/worst_paths.txt"
make -f "$FLOW_HOME/Makefile" \
  DESIGN_CONFIG="$root/$PNR_CONFIG_DIR/$PNR_BLOCK/config.mk" \
  PNR_CONFIG_DIR="$root/$PNR_CONFIG_DIR" \
  WORK_HOME="$out/flow" \
  SYNTH_NETLIST_FILES="$out/synth/netlist.v" \
  PNR_ROUTED_REPAIR_TCL="$root/tools/routed_repair.tcl" \
  OPENROAD_EXE="$(command -v laypnr)" \
  NUM_CORES="${PNR_CORES:-2}" \
  run RUN_SCRIPT="$root/$PNR_CONFIG_DIR/worst_paths.tcl" \
  PATHS_REPORT="$out/worst_paths.txt" PATH_COUNT="${PNR_PATH_COUNT:-10}" \
  > "$out/worst_paths.log" 2>&1
status=$?
if [ $status -ne 0 ] || ! tail -n 1 "$out/worst_paths.txt" 2>/dev/null | grep -qx end; then
  tail -n 10 "$out/worst_paths.log"
  echo "pnr_paths.sh: no complete report" >&2
  exit 1
fi
cat "$out/worst_paths.txt"
