#!/usr/bin/env bash
# Synthesis of one unit at the ASAP7 slow corner for an area and timing figure
#
# Usage: synth_unit.sh TOP FILE_LIST BUILD_DIR [PERIOD_NS] [CLOCK_PORT]
# Paths in the file list count from the list's own folder.
set -euo pipefail

top=$1
list=$(realpath "$2")
build=$3
period_ns=${4:-2.0345052}
clock=${5:-clk_i}

command -v gatesyn >/dev/null || { echo "synth_unit: gatesyn not found"; exit 1; }
: "${FLOW_HOME:?synth_unit: FLOW_HOME is not set}"
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
mkdir -p "$build"
build=$(realpath "$build")

# Slow corner, regular threshold voltage, sequential library first for its units
libs=()
for group in SEQ_RVT_SS_nldm_220123.lib INVBUF_RVT_SS_nldm_220122.lib.gz \
  SIMPLE_RVT_SS_nldm_211120.lib.gz AO_RVT_SS_nldm_211120.lib.gz OA_RVT_SS_nldm_211120.lib.gz; do
  libs+=(--lib "$lib_dir/asap7sc7p5t_$group")
done

# Macros from their Liberty files, last, never from their simulation models
for macro in fakeram7_2048x39 fakeram_256x128; do
  libs+=(--lib "$lib_dir/$macro.lib")
done
unit_list=$build/files.f
: >"$unit_list"
while read -r line; do
  case $line in
    -F*sim_macros.f | -f*sim_macros.f) continue ;;
    +incdir+/*) echo "$line" >>"$unit_list" ;;
    +incdir+*) echo "+incdir+$(dirname "$list")/${line#+incdir+}" >>"$unit_list" ;;
    -[Ff]\ /*) echo "$line" >>"$unit_list" ;;
    -[Ff]\ *) echo "${line%% *} $(dirname "$list")/${line#* }" >>"$unit_list" ;;
    -* | '' | '#'* | '//'*) echo "$line" >>"$unit_list" ;;
    /*) echo "$line" >>"$unit_list" ;;
    *) echo "$(dirname "$list")/$line" >>"$unit_list" ;;
  esac
done <"$list"

# The ASAP7 libraries count time in picoseconds
period_ps=$(awk -v ns="$period_ns" 'BEGIN { printf "%.3f", ns * 1000 }')
sdc=$build/$top.sdc
cat >"$sdc" <<SDC
create_clock -name clk -period $period_ps [get_ports $clock]
set_input_delay 0 -clock clk [delete_from_list [all_inputs] [get_ports $clock]]
set_output_delay 0 -clock clk [all_outputs]
SDC

log=$build/synth.log
status=0
gatesyn --top "$top" "${libs[@]}" --sdc "$sdc" --threads "$(nproc)" \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
  --same-polarity --stat "$build/cells.txt" -o "$build/$top.v" -F "$unit_list" >"$log" 2>&1 || status=$?
if [ "$status" -ne 0 ]; then
  tail -n 40 "$log"
  echo "synth_unit: FAILED (exit $status), see $log"
  exit 1
fi
cat "$build/cells.txt"
grep -i -E "slack|period|FLOW-04" "$log" || true
