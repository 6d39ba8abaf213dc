#!/usr/bin/env bash
# Compile and run one cocotb testbench on Poppy
# Usage: simulate.sh TOP SEED RANDOM_INIT_MODULE|- [-F list] [-D def] [-G param] [sources]
#        simulate.sh --settings    prints the cocotb settings of a run as NAME=VALUE lines
set -euo pipefail
shopt -s inherit_errexit

settings() {
  local python_bin libpython entry vpi
  command -v cocotb-config >/dev/null || { echo "simulate: cocotb-config not found" >&2; return 1; }
  python_bin=$(cocotb-config --python-bin)
  libpython=$(cocotb-config --libpython)
  entry=$(cocotb-config --pygpi-entry-point)
  vpi=$(cocotb-config --lib-name-path vpi icarus)
  echo "PYGPI_PYTHON_BIN=$python_bin"
  echo "GPI_USERS=$libpython;$entry"
  echo "BBY_COCOTB_VPI=$vpi"
}

if [ "${1:-}" = "--settings" ]; then
  settings
  exit 0
fi

top=$1
seed=$2
random_init=$3
shift 3

command -v poppy >/dev/null || { echo "simulate: poppy not found"; exit 1; }

# The four cocotb-config calls take about 1.7 s, so a caller that starts many runs asks once and
# hands the answers down
if [ -z "${BBY_COCOTB_VPI:-}" ]; then
  answers=$(settings)
  while IFS= read -r line; do
    export "${line?}"
  done <<<"$answers"
fi

init=()
if [ "$random_init" != "-" ]; then
  init=(--two-state="random:$seed" --two-state-module "$random_init")
fi

exec poppy sim --top "$top" --timescale 1ns/1ps --seed "$seed" \
  -vpi "$BBY_COCOTB_VPI" "${init[@]}" "$@"
