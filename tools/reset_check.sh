#!/usr/bin/env bash
# Reset check of the synthesized netlist in Poppy
#
# Usage: reset_check.sh BUILD_DIR NETLIST MACRO_LIST TOP
# Every flop starts unknown. Both resets are held for a while with the valid,
# select and pulse inputs low and the data inputs unknown, then released, and
# every control output must be known from then on.
set -euo pipefail

build=$1
netlist=$(realpath "$2")
macros=$(realpath "$3")
top=$4

command -v poppy >/dev/null || { echo "reset_check: poppy not found"; exit 1; }
: "${FLOW_HOME:?reset_check: FLOW_HOME is not set}"
for file in "$netlist" "$macros"; do
  [ -f "$file" ] || { echo "reset_check: $file not found"; exit 1; }
done
mkdir -p "$build"
build=$(realpath "$build")
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell

# Ports of the top, as the netlist declares them
ports=$build/ports.txt
awk -v top="$top" '
  $1 == "module" { inside = ($2 == top || index($2, top "(") == 1) }
  inside && ($1 == "input" || $1 == "output") && /;/ {
    line = $0; sub(/;.*/, "", line); sub(/^[ \t]*/, "", line)
    n = split(line, words, /[ \t]+/)
    range = (n > 2) ? words[2] : ""
    print words[1], (range == "" ? "-" : range), words[n]
  }
  inside && $1 == "endmodule" { exit }
' "$netlist" >"$ports"
[ -s "$ports" ] || { echo "reset_check: no ports of $top in $netlist"; exit 1; }

# Control outputs: valid, ready, error and interrupt strobes
controls=$(awk '$1 == "output" && $3 ~ /(valid|ready|err|irq)/ { print $3 }' "$ports")
[ -n "$controls" ] || { echo "reset_check: no control outputs found"; exit 1; }

tb=$build/tb_reset.sv
{
  echo '`timescale 1ns / 1ps'
  echo 'module tb_reset;'
  while read -r direction range name; do
    [ "$range" = "-" ] && range=""
    echo "  logic $range $name;"
  done <"$ports"
  echo
  echo "  $top dut (.*);"
  echo
  echo '  initial clk_pkt_i = 1'"'"'b0;'
  echo '  always #0.8335 clk_pkt_i = !clk_pkt_i;'
  echo '  initial clk_radio_i = 1'"'"'b0;'
  echo '  always #1.0173 clk_radio_i = !clk_radio_i;'
  echo
  echo '  // Idle controls, unknown data'
  echo '  initial begin'
  while read -r direction range name; do
    [ "$direction" = input ] || continue
    case $name in
      clk_*) ;;
      rst_*) echo "    $name = 1'b0;" ;;
      *valid* | psel_i | penable_i | frame_pulse_i) echo "    $name = '0;" ;;
      *) echo "    $name = 'x;" ;;
    esac
  done <"$ports"
  echo '    repeat (40) @(posedge clk_radio_i);'
  echo '    rst_pkt_ni = 1'"'"'b1;'
  echo '    rst_radio_ni = 1'"'"'b1;'
  echo '    repeat (20) @(posedge clk_pkt_i);'
  echo '    repeat (200) begin'
  echo '      @(negedge clk_pkt_i);'
  for name in $controls; do
    echo "      if (\$isunknown($name)) \$error(\"reset_check: $name unknown after reset\");"
  done
  echo '    end'
  echo '    $display("reset_check: every control output known");'
  echo '    $finish;'
  echo '  end'
  echo 'endmodule'
} >"$tb"

# Cell models of the kit and the macro models of the project
list=$build/files.f
{
  ls "$cells"/*RVT*.v "$cells/empty.v"
  sed -e 's/#.*//' "$macros" | awk -v dir="$(dirname "$macros")" 'NF { print ($1 ~ /^\// ? $1 : dir "/" $1) }'
  echo "$netlist"
  echo "$tb"
} >"$list"

log=$build/reset_check.log
status=0
(cd "$build" && poppy sim -f "$list" --top tb_reset --seed 1 -nospecify) >"$log" 2>&1 || status=$?
grep -h 'reset_check:' "$log" | head -n 20 || true
if [ "$status" -ne 0 ] || ! grep -q 'reset_check: every control output known' "$log"; then
  tail -n 20 "$log"
  echo "reset_check: FAILED (exit $status), see $log"
  exit 1
fi
if grep -q 'unknown after reset' "$log"; then
  echo "reset_check: FAILED, see $log"
  exit 1
fi
echo "reset_check: passed"
