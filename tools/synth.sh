#!/usr/bin/env bash
# Full-size synthesis at the ASAP7 slow corner with gatesyn
#
# Usage: synth.sh BUILD_DIR FILE_LIST TOP [SPLIT_UNIT..]
# Paths in the file list count from the list's own folder. The units that TOP
# instantiates keep their borders, so the netlist can be laid out unit by unit.
# The modules that a split unit instantiates keep theirs as well, so that its
# equivalence can be proved one submodule at a time. SYNTH_OPTIONS are added
# to the synthesize command, such as "-effort high -goal speed".
set -euo pipefail

build=$1
list=$(realpath "$2")
top=$3
shift 3
split_units=("$@")
root=$(cd "$(dirname "$0")/.." && pwd)
sdc=$root/syn/bby_top.sdc

command -v gatesyn >/dev/null || { echo "synth: gatesyn not found"; exit 1; }
: "${FLOW_HOME:?synth: FLOW_HOME is not set}"
platform=$FLOW_HOME/platforms/asap7
lib_dir=$platform/lib/NLDM
for file in "$list" "$sdc"; do
  [ -f "$file" ] || { echo "synth: $file not found"; exit 1; }
done
mkdir -p "$build"
build=$(realpath "$build")
rm -f "$build"/crossing_*.txt

# Sources, each counted from the list's folder
list_dir=$(dirname "$list")
sources=()
includes=()
while read -r word; do
  case $word in
    '' | '#'* | '//'*) continue ;;
    +incdir+*)
      for folder in $(tr '+' ' ' <<<"${word#+incdir+}"); do
        case $folder in
          /*) includes+=("$folder") ;;
          *) includes+=("$list_dir/$folder") ;;
        esac
      done
      ;;
    +* | -*) echo "synth: option $word of $list not understood"; exit 1 ;;
    /*) sources+=("$word") ;;
    *) sources+=("$list_dir/$word") ;;
  esac
done < <(sed -e 's/#.*//' -e 's,//.*,,' "$list" | tr -s ' \t' '\n\n')
for file in "${sources[@]}"; do
  [ -f "$file" ] || { echo "synth: $file of $list not found"; exit 1; }
done
include_options=""
for folder in "${includes[@]}"; do
  [ -d "$folder" ] || { echo "synth: include folder $folder of $list not found"; exit 1; }
  include_options+=" -include $folder"
done

# Units: the modules of the list that the top instantiates
top_file=$(grep -l -E "^\s*module\s+$top\b" "${sources[@]}" | head -n 1)
[ -n "$top_file" ] || { echo "synth: no module $top in $list"; exit 1; }
modules=$(sed -n -E 's/^\s*module\s+(\w+).*/\1/p' "${sources[@]}" | sort -u)
instantiated() {
  sed -n -E 's/^\s*(\w+)\s*(#\s*\(|u_\w+\s*\().*/\1/p' "$1" | sort -u |
    grep -x -F -f <(echo "$modules") || true
}
units=$(instantiated "$top_file")

# Submodules of the split units
submodules=""
for unit in "${split_units[@]}"; do
  grep -q -x -F "$unit" <<<"$units" || { echo "synth: $unit is no unit of $top"; exit 1; }
  unit_file=$(grep -l -E "^\s*module\s+$unit\b" "${sources[@]}" | head -n 1)
  below=$(instantiated "$unit_file")
  [ -n "$below" ] || { echo "synth: $unit instantiates no module of its own"; exit 1; }
  submodules="$submodules $below"
done

# Slow corner, regular threshold voltage, sequential library first for its units
libs=()
for group in SEQ_RVT_SS_nldm_220123.lib INVBUF_RVT_SS_nldm_220122.lib.gz \
  SIMPLE_RVT_SS_nldm_211120.lib.gz AO_RVT_SS_nldm_211120.lib.gz OA_RVT_SS_nldm_211120.lib.gz; do
  libs+=("$lib_dir/asap7sc7p5t_$group")
done

# Macros the wrapper tiles, read last and kept as black boxes
macro_names=(fakeram7_2048x39 fakeram_256x128)
lefs=("$platform/lef/asap7_tech_1x_201209.lef" "$platform/lef/asap7sc7p5t_28_R_1x_220121a.lef")
for macro in "${macro_names[@]}"; do
  libs+=("$lib_dir/$macro.lib")
  lefs+=("$platform/lef/$macro.lef")
done

script=$build/synth.tcl
cat >"$script" <<TCL
read_liberty {${libs[*]}}
read_lef {${lefs[*]}}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}
set_design_rules -same_polarity
set_thread_count $(nproc)
read_rtl -top $top$include_options {${sources[*]}}
set_keep_hierarchy -in_place {$(echo $units $submodules)}
set_reset_inputs {$(sed -n -E 's/^\s*input\s+(logic\s+)?(rst_\w*ni)\b.*/\2/p' "$top_file" | tr '\n' ' ')}
read_sdc $sdc

# Registers stay as written, but for those that are constant by their text.
# The free policy also drops bits that a proof from reset finds constant, and
# the equivalence check must then find that proof again, which it did not do
# within half an hour for bby_csr_enable_check and bby_src_engine.
set_register_policy keep
synthesize ${SYNTH_OPTIONS:-}

report_results > $build/results.txt
report_cell_usage > $build/cells.txt
report_estimate -path_count 2 > $build/estimate.txt
write_netlist $build/$top.v

set timing [open $build/timing.txt w]
foreach clock [all_clocks] {
  puts \$timing "clock [get_name \$clock] period [get_property \$clock period]"
}
close \$timing
foreach clock [all_clocks] {
  set name [get_name \$clock]
  report_checks -to \$clock -digits 1 > $build/timing_\$name.txt
}
report_checks -path_count 1000000 -slack_max 0 -format end -digits 1 > $build/failing.txt

# Crossings between the two clocks, timed whole under the limits of the SDC
foreach {from to} {clk_pkt clk_radio clk_radio clk_pkt} {
  if {[llength [get_clocks -quiet \$from]] && [llength [get_clocks -quiet \$to]]} {
    report_checks -from [get_clocks \$from] -to [get_clocks \$to] -digits 1 > $build/crossing_\${from}_\${to}.txt
  }
}
TCL

log=$build/synth.log
status=0
gatesyn "$script" >"$log" 2>&1 || status=$?
if [ "$status" -ne 0 ]; then
  tail -n 40 "$log"
  echo "synth: FAILED (exit $status), see $log"
  exit 1
fi

# Every report must be there and hold its figures
fail() { echo "synth: FAILED, $1" >&2; exit 1; }
for name in results cells timing failing; do
  [ -f "$build/$name.txt" ] || fail "no $name report"
done
grep -q -E '^cells [0-9]+' "$build/results.txt" || fail "no cell count in results.txt"
grep -q -E '^area [0-9.]+' "$build/results.txt" || fail "no area in results.txt"
grep -q '^clock ' "$build/timing.txt" || fail "no clock in the constraints"
[ -s "$build/$top.v" ] || fail "no netlist"

summary=$build/summary.txt
{
  echo "top $top"
  grep -E '^(cells|registers|area|worst slack|total negative slack|cpu|peak memory) ' "$build/results.txt"
  echo
  echo "unit instances cells area (kept modules inside included)"
  awk -v top="$top" -v units="$units" '
    function base(name) { sub(/(__[0-9a-f]+)?(\$[0-9]+)?$/, "", name); return name }
    function total(name, what,   n, i, parts, sum) {
      sum = (what == "cells") ? own[name] : own_area[name]
      n = split(kids[name], parts, " ")
      for (i = 1; i <= n; i += 2) sum += parts[i + 1] * total(parts[i], what)
      return sum
    }
    BEGIN { split(units, list, " ") }
    /^=== / { module = $2; below = 0; next }
    $NF == "cells" { own[module] = $1; own_area[module] = $2 }
    $2 == "-" && $3 == "submodules" { below = 1; next }
    below && $2 == "-" && NF == 3 { kids[module] = kids[module] " " $3 " " $1 }
    END {
      n = split(kids[top], parts, " ")
      for (i = 1; i <= n; i += 2) {
        unit = base(parts[i])
        places[unit] += parts[i + 1]
        cells[unit] += parts[i + 1] * total(parts[i], "cells")
        area[unit] += parts[i + 1] * total(parts[i], "area")
      }
      for (i = 1; i in list; i++) {
        unit = list[i]
        if (!(unit in cells)) { print "missing " unit; continue }
        printf "%s %d %d %.1f\n", unit, places[unit], cells[unit], area[unit]
      }
    }
  ' "$build/cells.txt"
  echo
  echo "clock period worst_setup_slack endpoint"
  while read -r _ clock _ period; do
    report=$build/timing_$clock.txt
    line=$(grep -m 1 -E '^Endpoint .*, slack ' "$report" || true)
    [ -n "$line" ] || fail "no timed path to clock $clock"
    echo "$clock $period $(sed -E 's/^Endpoint (.*), slack ([-0-9.e+]+).*/\2 \1/' <<<"$line")"
  done <"$build/timing.txt"
  echo
  echo "crossing worst_slack endpoint"
  if [ "$(grep -c -E '^clock clk_(pkt|radio) ' "$build/timing.txt")" -eq 2 ]; then
    for pair in "clk_pkt clk_radio" "clk_radio clk_pkt"; do
      report=$build/crossing_${pair/ /_}.txt
      line=$(grep -s -m 1 -E '^Endpoint .*, slack ' "$report" || true)
      [ -n "$line" ] || fail "no timed crossing $pair"
      echo "$pair $(sed -E 's/^Endpoint (.*), slack ([-0-9.e+]+).*/\2 \1/' <<<"$line")"
    done
  fi
  echo
  echo "failing endpoints $(grep -c '^Endpoint ' "$build/failing.txt" || true)"
} >"$summary"
cat "$summary"

# Failing paths grouped by start and end register, bit and stream indices left out
awk '
  function group(name) {
    gsub(/\[[0-9]+\]/, "[*]", name)
    sub(/\$_[A-Z0-9_]+/, "", name)
    sub(/\/[A-Z]+$/, "", name)
    return name
  }
  /^Endpoint / {
    end = $0; sub(/^Endpoint /, "", end); sub(/, slack .*/, "", end)
    slack = $0; sub(/.*, slack /, "", slack); sub(/,.*/, "", slack)
    start = "(none)"
    if ($0 ~ /, from /) { start = $0; sub(/.*, from /, "", start) }
    key = group(start) " " group(end)
    count[key]++
    if (!(key in worst) || slack + 0 < worst[key]) worst[key] = slack + 0
  }
  END { for (key in worst) printf "%.1f %d %s\n", worst[key], count[key], key }
' "$build/failing.txt" | sort -n >"$build/failing_groups.txt"
echo "failing path groups (worst slack, endpoints, start, end): $build/failing_groups.txt"
head -n 20 "$build/failing_groups.txt"
if grep -q '^missing ' "$summary"; then
  fail "units without a cell count: $(sed -n 's/^missing //p' "$summary" | tr '\n' ' ')"
fi
