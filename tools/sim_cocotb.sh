#!/usr/bin/env bash
# Run one cocotb test module on the simulator
#   sim_cocotb.sh BUILD_DIR TOPLEVEL TEST_MODULES [simulator arguments...]
# PYTHONPATH must already reach the test modules.
set -euo pipefail

build=$(realpath -m "$1")
top=$2
modules=$3
shift 3

mkdir -p "$build"
command -v poppy >/dev/null || { echo "sim_cocotb: simulator not found" >&2; exit 2; }

export COCOTB_TEST_MODULES=$modules
export COCOTB_TOPLEVEL=$top
export COCOTB_RESULTS_FILE=$build/results.xml
export COCOTB_RANDOM_SEED=${COCOTB_RANDOM_SEED:-1}

# Ask cocotb-config once for every run that shares ETQ_SIM_CACHE, because each
# call starts Python and the four of them cost about half a CPU second
cache=${ETQ_SIM_CACHE:-}
answers=$cache/cocotb-$(command -v cocotb-config | cksum | cut -d' ' -f1).env
if [ -n "$cache" ] && [ -f "$answers" ]; then
  # shellcheck disable=SC1090
  source "$answers"
else
  PYGPI_PYTHON_BIN=$(cocotb-config --python-bin)
  GPI_USERS="$(cocotb-config --libpython);$(cocotb-config --pygpi-entry-point)"
  VPI_LIB=$(cocotb-config --lib-name-path vpi icarus)
  if [ -n "$cache" ]; then
    # Write a new file and rename it, so that a parallel run never reads half of one
    mkdir -p "$cache"
    part=$(mktemp "$answers.XXXXXX")
    declare -p PYGPI_PYTHON_BIN GPI_USERS VPI_LIB >"$part"
    mv -f "$part" "$answers"
  fi
fi
export PYGPI_PYTHON_BIN GPI_USERS

# ETQ_RANDOM_INIT asks for a random two-state start of every flop of the top
random_init=()
if [ -n "${ETQ_RANDOM_INIT:-}" ]; then
  random_init=(--two-state=random:"$ETQ_RANDOM_INIT" --two-state-module "$top")
fi

# End the run at the first error, so that a failed design assertion stops the
# test at once and cocotb fails it, instead of running on to the time limit
rm -f "$COCOTB_RESULTS_FILE"
echo "sim_cocotb: $top with $modules in $build"
cd "$build"
poppy sim --stop-after-errors 1 "$@" ${random_init[@]+"${random_init[@]}"} --top "$top" --timescale 1ns/1ps \
  -vpi "$VPI_LIB"
