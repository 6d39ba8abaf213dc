#!/usr/bin/env bash
# One top-level cocotb test on the synthesized netlist in Poppy
#
# Usage: gate_test.sh BUILD_DIR NETLIST MACRO_LIST RUN_TEST_ARGS..
# RUN_TEST_ARGS are those of dv/run_test.py that name the top, the test module
# and the test case, without file lists. The netlist, the platform's cell
# models and the macro models of MACRO_LIST stand in for the RTL. The test
# runs without timing checks from unknown flops on GATE_TEST_THREADS threads,
# GATE_TEST_BUDGET_S bounds its wall-clock time, and status.txt in BUILD_DIR
# tells how far it got. BBY_FRAME_PERIOD, where set, is the test's frame
# period in radio cycles.
set -euo pipefail

build=$1
netlist=$(realpath "$2")
macros=$(realpath "$3")
shift 3
run=("$@")
budget=${GATE_TEST_BUDGET_S:-9000}
threads=${GATE_TEST_THREADS:-2}
root=$(cd "$(dirname "$0")/.." && pwd)

command -v poppy >/dev/null || { echo "gate_test: poppy not found"; exit 1; }
: "${FLOW_HOME:?gate_test: FLOW_HOME is not set}"
for file in "$netlist" "$macros"; do
  [ -f "$file" ] || { echo "gate_test: $file not found"; exit 1; }
done
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
models=("$cells"/*RVT*.v "$cells/empty.v")
[ -f "${models[0]}" ] || { echo "gate_test: no cell models in $cells"; exit 1; }
grep -q -- '--testcase' <<<"${run[*]}" || { echo "gate_test: no test case given"; exit 1; }

# A period that the test module never reads would run the full frame unnoticed
if [ -n "${BBY_FRAME_PERIOD:-}" ]; then
  module=""
  folders=()
  for ((i = 0; i + 1 < ${#run[@]}; i++)); do
    case ${run[i]} in
      --module) module=${run[i + 1]} ;;
      --pythonpath) folders+=("${run[i + 1]}") ;;
    esac
  done
  readers=$(cd "$root" && grep -l -s BBY_FRAME_PERIOD "${folders[@]/%//$module.py}" || true)
  [ -n "$readers" ] || { echo "gate_test: $module does not read BBY_FRAME_PERIOD"; exit 1; }
  echo "gate_test: frame period $BBY_FRAME_PERIOD radio cycles"
fi

mkdir -p "$build"
build=$(realpath "$build")
sources=()
for file in "${models[@]}" "$netlist"; do
  sources+=(--source "$file")
done

log=$build/gate_test.log
status=0
cd "$root"
timeout --kill-after=60 "$budget" python3 dv/run_test.py --build "$build/run" --seed 1 "${run[@]}" \
  --filelist "$macros" "${sources[@]}" --sim-arg=-nospecify --sim-arg=--threads="$threads" \
  --sim-arg=--status --sim-arg="$build/status.txt" >"$log" 2>&1 || status=$?
cat "$log"
if [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
  echo "gate_test: FAILED, over the budget of $budget s"
  exit 1
fi
if [ "$status" -ne 0 ] || ! grep -q '^PASS ' "$log" || grep -q '^FAIL ' "$log"; then
  echo "gate_test: FAILED (exit $status), see $build/run/sim.log"
  exit 1
fi
grep -h -E 'SIM TIME|TESTS=' "$build/run/sim.log" | tail -n 2 || true
echo "gate_test: passed"
