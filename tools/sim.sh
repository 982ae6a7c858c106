#!/usr/bin/env bash
# Compile and run a SystemVerilog testbench: tools/sim.sh [simulator arguments]
set -euo pipefail
exec poppy sim "$@"
