#!/usr/bin/env bash
# Gate-level runs of make pnr: gatesyn builds the reduced top, Poppy runs
# the reset check from unknown state and one top-level test on the netlist
set -uo pipefail

for name in PNR_OUT PNR_CELL_LIBS PNR_CELL_MODELS PNR_GATES_SDC PNR_GATES_TEST; do
  if [ -z "${!name:-}" ]; then
    echo "gate_sim.sh: $name is not set" >&2
    exit 3
  fi
done
root=$(pwd -P)
out=$(realpath -m "$PNR_OUT")
cores=${PNR_CORES:-3}
steps=$out/steps.txt
rm -rf "$out"
mkdir -p "$out"
: > "$steps"

record() {
  echo "$1 $2" >> "$steps"
}

# Synthesis of the reduced top
args=(--top smn_llc_top --reset rst_ni --same-polarity --threads "$cores")
for parameter in ${PNR_GATES_PARAMS:-}; do
  args+=(-G "$parameter")
done
for library in $PNR_CELL_LIBS ${PNR_MACRO_LIBS:-}; do
  args+=(--lib "$library")
done
for pattern in ${PNR_DONT_USE:-}; do
  args+=(--dont-use "$pattern")
done
gatesyn "${args[@]}" --sdc "$PNR_GATES_SDC" -o "$out/synthesized.v" \
  -f rtl/smn_llc.f -f rtl/common/macros/macros.f > "$out/synth.log" 2>&1
status=$?
record synthesis $status
if [ $status -ne 0 ]; then
  tail -n 20 "$out/synth.log"
  exit 1
fi

# The testbench sets the top's parameters, which a netlist has lost. They
# are declared again, unused, with the values the netlist was built for.
declarations=""
for parameter in ${PNR_GATES_PARAMS:-}; do
  declarations+="${declarations:+, }parameter int unsigned ${parameter%%=*} = ${parameter#*=}"
done
sed "s/^module smn_llc_top(/module smn_llc_top #($declarations) (/" "$out/synthesized.v" \
  > "$out/netlist.v"
if ! grep -q "^module smn_llc_top #(" "$out/netlist.v"; then
  echo "gate_sim.sh: no smn_llc_top module header in the netlist" >&2
  record reset no-top
  record test no-top
  exit 1
fi

# Packages for the testbench, the netlist, the kit's cells, our RAM models
{
  echo "+incdir+$root/rtl/common"
  for package in smn_pkg smn_slice_pkg smn_reg_pkg; do
    echo "$root/rtl/pkg/$package.sv"
  done
  echo "$out/netlist.v"
  for model in $PNR_CELL_MODELS; do
    echo "$model"
  done
  sed "s|^|$root/|" rtl/common/macros/macros.f
  echo "-nospecify"
} > "$out/design.f"

# Reset from unknown state, four states throughout
parameters=()
for parameter in ${PNR_GATES_PARAMS:-}; do
  parameters+=("-G$parameter")
done
(cd "$out" && poppy sim --timescale 1ns/1ps -f design.f "${parameters[@]}" \
  "$root/syn/pnr/gates/smn_gates_reset_tb.sv" --top smn_gates_reset_tb > reset.log 2>&1)
status=$?
record reset $status
tail -n 1 "$out/reset.log"

# One top-level test, also from unknown state, at the netlist's parameters
overrides=()
for parameter in ${PNR_GATES_PARAMS:-}; do
  overrides+=(--param "$parameter")
done
SMN_DESIGN_F=$out/design.f SMN_RANDOM_INIT_SEED="" \
  python3 dv/run.py -j 1 --start x --timeout "${PNR_GATES_SECONDS:-7200}" \
  --build "$out/dv" "${overrides[@]}" "$PNR_GATES_TEST" > "$out/test.log" 2>&1
status=$?
if [ $status -eq 0 ] && ! grep -q "^PASS " "$out/test.log"; then
  status=no-pass
fi
record test $status
tail -n 3 "$out/test.log"

grep -qv " 0$" "$steps" && exit 1
exit 0
