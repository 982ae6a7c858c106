#!/usr/bin/env bash
# Run cocotb tests on the prebuilt coverage model: model_sim.sh TOPLEVEL TEST_MODULES [-f list] [-Gname=value]...
set -euo pipefail
toplevel=$1
modules=$2
shift 2
model=${SMN_COVERAGE_MODEL:?no coverage model given, run dv/coverage/run_coverage.py}

# The model is compiled once, so a test that asks for other parameters cannot run on it
plusargs=()
while [ $# -gt 0 ]; do
  case $1 in
    +*)
      plusargs+=("$1")
      shift
      ;;
    -f)
      shift 2
      ;;
    -G*)
      if [[ " ${SMN_COVERAGE_PARAMETERS:-} " != *" $1 "* ]]; then
        echo "ERROR: the coverage model is built with ${SMN_COVERAGE_PARAMETERS:-no parameters}, not $1"
        exit 2
      fi
      shift
      ;;
    *)
      echo "ERROR: unexpected simulator argument $1"
      exit 2
      ;;
  esac
done

export COCOTB_TOPLEVEL=$toplevel
export COCOTB_TEST_MODULES=$modules
# Each cocotb-config call starts Python through the pyenv shim (about 0.4 s of
# CPU), so the runner asks once and passes the answers down.
export PYGPI_PYTHON_BIN=${SMN_COCOTB_PYTHON:-$(cocotb-config --python-bin)}
export GPI_USERS=${SMN_COCOTB_GPI_USERS:-"$(cocotb-config --libpython);$(cocotb-config --pygpi-entry-point)"}
export COCOTB_TRUST_INERTIAL_WRITES=1

# A raised error limit lets the run finish after a failed assertion, so the
# results file is written and the model exits non-zero at the end.
exec "$model" \
  +verilator+seed+"${SMN_RANDOM_INIT_SEED:-1}" \
  +verilator+rand+reset+2 \
  +verilator+error+limit+1000 \
  +verilator+coverage+file+coverage.dat \
  "${plusargs[@]}"
