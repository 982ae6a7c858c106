#!/usr/bin/env bash
# Run cocotb tests on the simulator: tools/cocotb_sim.sh TOPLEVEL TEST_MODULES [simulator arguments]
# The results land in ./results.xml of the current folder; a failed test still exits 0.
set -euo pipefail
toplevel=$1
modules=$2
shift 2
python_bin=$(cocotb-config --python-bin)
export COCOTB_TOPLEVEL=$toplevel
export COCOTB_TEST_MODULES=$modules
export PYGPI_PYTHON_BIN=$python_bin
export GPI_USERS="$(cocotb-config --libpython);$(cocotb-config --pygpi-entry-point)"
extra=()
# Compiled work is kept between runs of the same design when a cache folder is
# given. Note that poppy leaves the cache alone once a VPI library is loaded, so
# every cocotb run compiles the design again (about 12 CPU seconds).
if [ -n "${SMN_SIM_CACHE:-}" ]; then
  extra+=(--cache "$SMN_SIM_CACHE")
fi
# Random two-state start of the named module, drawn from the seed. We use the
# two-state option because -initreg sets only UDP tables and leaves RTL flops X.
if [ -n "${SMN_RANDOM_START_SEED:-}" ]; then
  extra+=("--two-state=random:$SMN_RANDOM_START_SEED" --two-state-module "${SMN_RANDOM_START_MODULE:?no module for the random start}")
fi
# One build thread. With the default, a short test took about a third more CPU
# time and 0.7 GB more memory, and a 3,800-cycle test the same CPU time.
exec poppy sim --build-threads 1 "${extra[@]}" --timescale 1ns/1ps -vpi "$(cocotb-config --lib-name-path vpi icarus)" --top "$toplevel" "$@"
