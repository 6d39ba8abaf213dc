#!/usr/bin/env bash
# Layout of one unit of the synthesized netlist with laypnr under OpenROAD-flow-scripts
#
# Usage: pnr.sh [-k] BUILD_DIR NETLIST UNIT [FLOW_TARGET]
# The unit's module is taken out of the netlist and laid out from
# syn/config.mk and syn/bby_top.sdc. The flow runs to FLOW_TARGET (finish
# by default), and the result is checked for unrouted nets, router DRC
# violations, negative setup or hold slack at both corners and crossings
# between the clocks over their limit. With -k the modules kept inside the
# unit keep their ports through layout, and the routed netlist must still
# hold each of them.
set -euo pipefail

keep_modules=0
if [ "${1:-}" = -k ]; then
  keep_modules=1
  shift
fi
build=$1
netlist=$(realpath "$2")
unit=$3
target=${4:-finish}
root=$(cd "$(dirname "$0")/.." && pwd)
config=$root/syn/config.mk

laypnr=$(command -v laypnr) || { echo "pnr: laypnr not found"; exit 1; }
: "${FLOW_HOME:?pnr: FLOW_HOME is not set}"
[ -f "$netlist" ] || { echo "pnr: $netlist not found"; exit 1; }
[ -f "$config" ] || { echo "pnr: $config not found"; exit 1; }

mkdir -p "$build"
build=$(realpath "$build")
work=$build/$unit
fresh=$build/$unit.new.v

# The unit's module, under the name synthesis gave it, with the kept modules
# inside it (the reset synchronizers of bby_cdc)
module=$(sed -n -E "s/^module ($unit(__[0-9a-f]+)?)[ (].*/\1/p" "$netlist" | head -n 1)
[ -n "$module" ] || { echo "pnr: no module $unit in $netlist"; exit 1; }
awk -v module="$module" '
  function name_of(word) { sub(/\(.*/, "", word); return word }
  FNR == 1 { pass++ }
  pass == 1 && $1 == "module" { defined[name_of($2)] = 1 }
  pass == 2 && $1 == "module" { current = name_of($2) }
  pass == 2 && $1 in defined && $1 != current { uses[current] = uses[current] " " $1 }
  pass == 3 && FNR == 1 {
    wanted[module] = 1
    queue[1] = module
    tail = 1
    for (head = 1; head <= tail; head++) {
      n = split(uses[queue[head]], names, " ")
      for (i = 1; i <= n; i++) {
        if (!(names[i] in wanted)) { wanted[names[i]] = 1; queue[++tail] = names[i] }
      }
    }
  }
  pass == 3 && $1 == "module" { keep = name_of($2) in wanted }
  pass == 3 && keep { print }
' "$netlist" "$netlist" "$netlist" >"$fresh"
grep -q -E "^module $module[ (]" "$fresh" || { echo "pnr: module $module not copied"; exit 1; }

# With PNR_REUSE=1 a finished layout of the same unit netlist, made with the
# same settings and scripts, stands for a new one
inputs=$( { cat "$fresh" "$config" "$root"/syn/*.tcl "$root/syn/bby_top.sdc" "$0" \
  "$root/tools/keep_module_ports.tcl"; echo "keep $keep_modules target $target"; } | md5sum | cut -d ' ' -f 1)
if [ "${PNR_REUSE:-0}" = 1 ] && [ -f "$work/verdict" ] && [ "$(cat "$work/inputs.md5" 2>/dev/null)" = "$inputs" ]; then
  rm -f "$fresh"
  cat "$work/summary.txt"
  echo "pnr: $unit $(cat "$work/verdict"), from the earlier layout of the same netlist"
  [ "$(cat "$work/verdict")" = pass ]
  exit
fi

# A fresh start, as the flow does not see changes of the settings
rm -rf "${work:?}"
mkdir -p "$work"
mv "$fresh" "$work/$unit.v"

kept=$(sed -n -E 's/^module ([^ (]+)[ (].*/\1/p' "$work/$unit.v" | grep -v -x -F "$module" || true)
hook=()
if [ "$keep_modules" -eq 1 ]; then
  [ -n "$kept" ] || { echo "pnr: $unit keeps no module inside it in $netlist"; exit 1; }
  hook=(POST_SYNTH_TCL="$root/tools/keep_module_ports.tcl")
fi

log=$work/flow.log
start=$(date +%s)
status=0

# The flow's make must not inherit the options of a calling make, such as -k
MAKEFLAGS= MAKELEVEL= make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" WORK_HOME="$work" \
  DESIGN_NAME="$module" DESIGN_NICKNAME="$unit" SYNTH_NETLIST_FILES="$work/$unit.v" \
  OPENROAD_EXE="$laypnr" NUM_CORES="${PNR_THREADS:-$(nproc)}" "${hook[@]}" "$target" >"$log" 2>&1 || status=$?
seconds=$(($(date +%s) - start))
if [ "$status" -ne 0 ]; then
  tail -n 30 "$log"
  echo "pnr: $unit FAILED in the flow (exit $status) after ${seconds} s, see $log"
  exit 1
fi

# The stage databases before the last take some 5 GB for bby_src alone and are
# never read again once the flow has finished
[ "$target" != finish ] || rm -f "$work"/results/asap7/"$unit"/base/[1-5]_*.odb

# Every kept module is still in the routed netlist, with the ports it had
if [ "$keep_modules" -eq 1 ]; then
  if grep -h -E 'LPN-019[13]' "$work"/logs/asap7/"$unit"/base/*.log | head -n 5 | grep .; then
    echo "pnr: $unit FAILED, a kept module got a new port or its places differ"
    exit 1
  fi
  routed=$work/results/asap7/$unit/base/6_final.v
  [ -f "$routed" ] || { echo "pnr: $unit has no routed netlist"; exit 1; }
  for name in $kept; do
    base=$(sed -E 's/(__[0-9a-f]+)?(\$[0-9]+)?$//' <<<"$name")
    grep -q -E '^module \\?'"$base"'(__[0-9a-f]+)?(\$[0-9]+)?[ (]' "$routed" ||
      { echo "pnr: $unit lost the module $name in layout"; exit 1; }
  done
fi

# Constraints that leave a port or a flop untimed show up in the setup check
logs=$work/logs/asap7/$unit/base
warnings=$(sed -n '/Floorplan check_setup/,/number instances/p' "$logs/2_1_floorplan.log" |
  grep -E '^(\[WARNING STA|Warning:)' | grep -v 'STA-1122' || true)
if [ -n "$warnings" ]; then
  echo "$warnings" | head -n 10
  echo "pnr: $unit FAILED, the timing setup check warns"
  exit 1
fi

# Routing, DRC and slack
reports=$work/reports/asap7/$unit/base
corners=$reports/corners.rpt
drc=$reports/5_route_drc.rpt
[ -f "$corners" ] || { echo "pnr: $unit has no corner report"; exit 1; }
[ -f "$drc" ] || { echo "pnr: $unit has no router DRC report"; exit 1; }
violations=$(grep -c -i '^violation type' "$drc" || true)
route_log=$logs/5_2_route.log
final_count=$(sed -n -E 's/.*Number of violations = ([0-9]+).*/\1/p' "$route_log" | tail -n 1)
[ -n "$final_count" ] || { echo "pnr: $unit has no violation count in $route_log"; exit 1; }
[ "$final_count" -eq "$violations" ] || violations=$((violations > final_count ? violations : final_count))
summary=$work/summary.txt
{
  echo "unit $unit"
  echo "module $module"
  echo "seconds $seconds"
  echo "drc_violations $violations"
  cat "$corners"
} >"$summary"
cat "$summary"

verdict=pass
unrouted=$(awk '$1 == "unrouted_nets" { print $2 }' "$corners")
[ -n "$unrouted" ] || { echo "pnr: $unit has no count of unrouted nets"; exit 1; }
[ "$unrouted" -eq 0 ] || verdict=fail
[ "$violations" -eq 0 ] || verdict=fail
for corner in WC BC; do
  for check in setup hold; do
    slack=$(awk -v corner=$corner -v check=$check '$1 == corner && $2 == check { print $4 }' "$corners")
    case $slack in
      '') echo "pnr: $unit has no $check slack at $corner"; exit 1 ;;
      none) ;;
      -*) verdict=fail ;;
    esac
  done
done

# Crossings. Where the constraints name both clocks, the report must hold one
# line each way, and no crossing may be over its limit.
final_sdc=$work/results/asap7/$unit/base/6_final.sdc
[ -f "$final_sdc" ] || { echo "pnr: $unit has no final constraints"; exit 1; }
sdc_clocks=$(sed -n -E 's/^create_clock .*-name \{?([A-Za-z_0-9]+)\}?( .*)?$/\1/p' "$final_sdc" | sort -u | xargs)
[ -n "$sdc_clocks" ] || { echo "pnr: $unit has no clock in $final_sdc"; exit 1; }
report_clocks=$(awk '$1 == "clocks" { $1 = ""; print }' "$corners" | xargs -n 1 | sort -u | xargs)
[ "$report_clocks" = "$sdc_clocks" ] ||
  { echo "pnr: $unit reports clocks '$report_clocks' against '$sdc_clocks' in its constraints"; exit 1; }
if [ "$(wc -w <<<"$sdc_clocks")" -gt 1 ]; then
  for pair in "clk_pkt clk_radio" "clk_radio clk_pkt"; do
    lines=$(awk -v pair="$pair" '$1 == "crossing" && $2 " " $3 == pair' "$corners")
    [ "$(grep -c . <<<"$lines")" -eq 1 ] || { echo "pnr: $unit has no single crossing line $pair"; exit 1; }
    [ "$lines" != "crossing $pair none" ] || continue
    grep -q -E '^crossing [a-z_]+ [a-z_]+ arrival -?[0-9.]+ limit -?[0-9.]+ slack -?[0-9.]+ failing [0-9]+ end [^ ]+$' \
      <<<"$lines" || { echo "pnr: $unit crossing line not understood: $lines"; exit 1; }
    if awk '{ exit !($5 > $7 || $9 < 0 || $11 > 0) }' <<<"$lines"; then
      verdict=fail
    fi
  done
fi

echo "$inputs" >"$work/inputs.md5"
echo "$verdict" >"$work/verdict"
echo "pnr: $unit $verdict"
[ "$verdict" = pass ]
