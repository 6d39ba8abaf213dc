#!/usr/bin/env bash
# Equivalence of a routed unit with its RTL, by eqcheck
#
# Usage: eqcheck.sh BUILD_DIR FILE_LIST UNIT ROUTED_NETLIST
# The reference is written from the sources of the file list with UNIT as its
# top. Macros are compared at their pins.
set -euo pipefail

build=$1
list=$(realpath "$2")
unit=$3
routed=$(realpath "$4")

for tool in gatesyn eqcheck; do
  command -v $tool >/dev/null || { echo "eqcheck: $tool not found"; exit 1; }
done
: "${FLOW_HOME:?eqcheck: FLOW_HOME is not set}"
for file in "$list" "$routed"; do
  [ -f "$file" ] || { echo "eqcheck: $file not found"; exit 1; }
done
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM

# eqcheck refuses inputs in its working folder, so they go one folder below
mkdir -p "$build/$unit/in"
work=$(realpath "$build/$unit")
rm -f "$work/in/"* "$work/report.json" "$work/eq.log"
cp "$routed" "$work/in/net.v"

libs=()
for name in asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz fakeram7_2048x39.lib fakeram_256x128.lib; do
  libs+=("$lib_dir/$name")
done

# Reference
cd "$work"
status=0
gatesyn ref --top "$unit" $(printf -- '--lib %s ' "${libs[@]}") -o in/ref.v \
  --findings in/ref.findings -F "$list" >ref.log 2>&1 || status=$?
if [ "$status" -ne 0 ]; then
  tail -n 20 ref.log
  echo "eqcheck: $unit FAILED, no reference (exit $status)"
  exit 1
fi

# Clocks are the unit's clock ports; with two of them the crossings go unchecked
clocks=()
for port in clk_i clk_pkt_i clk_radio_i; do
  grep -q -E "^\s*input\s+$port\s*;" in/ref.v && clocks+=("'$port'")
done
[ "${#clocks[@]}" -gt 0 ] || { echo "eqcheck: no clock port found in the reference of $unit"; exit 1; }

{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$unit'"
  echo "verilog_design2_top: '$unit'"
  echo "liberty_files: [$(printf "'%s', " "${libs[@]}" | sed 's/, $//')]"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: [$(IFS=,; echo "${clocks[*]}" | sed 's/,/, /g')]"
  [ "${#clocks[@]}" -eq 1 ] || echo "control_rule: off"
  echo "budget_wall_s: 1800"
  echo "threads: $(nproc)"
  echo "report_json: 'report.json'"
  echo "log_file: 'eq.log'"
} >job.yaml

status=0
eqcheck --config job.yaml >eq.out 2>&1 || status=$?
grep -h 'Verdict:' eq.out || true
if [ "$status" -ne 0 ]; then
  echo "eqcheck: $unit FAILED (exit $status), see $work/eq.out"
  exit 1
fi
echo "eqcheck: $unit equivalent"
