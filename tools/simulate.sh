#!/usr/bin/env bash
# Compile and run one cocotb testbench on Poppy
# Usage: simulate.sh TOP SEED RANDOM_INIT_MODULE|- [-F list] [-D def] [-G param] [sources]
set -euo pipefail

top=$1
seed=$2
random_init=$3
shift 3

command -v poppy >/dev/null || { echo "simulate: poppy not found"; exit 1; }

export PYGPI_PYTHON_BIN
PYGPI_PYTHON_BIN=$(cocotb-config --python-bin)
export GPI_USERS
GPI_USERS="$(cocotb-config --libpython);$(cocotb-config --pygpi-entry-point)"

init=()
if [ "$random_init" != "-" ]; then
  init=(--two-state="random:$seed" --two-state-module "$random_init")
fi

exec poppy sim --top "$top" --timescale 1ns/1ps --seed "$seed" \
  -vpi "$(cocotb-config --lib-name-path vpi icarus)" "${init[@]}" "$@"
