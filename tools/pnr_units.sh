#!/usr/bin/env bash
# Layout and equivalence check of several units in turn, with a table of their results
#
# Usage: pnr_units.sh BUILD_DIR FILE_LIST NETLIST UNIT..
# Every unit is laid out and checked even after a failure, and the run fails
# if any did.
set -uo pipefail

build=$1
list=$2
netlist=$3
shift 3
[ "$#" -gt 0 ] || { echo "pnr: no units given"; exit 1; }
mkdir -p "$build"

failed=()
for unit in "$@"; do
  echo "pnr: $unit"
  bash "$(dirname "$0")/pnr.sh" "$build" "$netlist" "$unit" || failed+=("$unit")
  routed=$build/$unit/results/asap7/$unit/base/6_final.v
  if [ -f "$routed" ]; then
    bash "$(dirname "$0")/eqcheck.sh" "$build/eqcheck" "$list" "$unit" "$routed" &&
      echo "equivalent yes" >>"$build/$unit/summary.txt" || failed+=("$unit")
  fi
done

table=$build/summary.txt
{
  printf '%-14s %8s %10s %6s %4s %9s %9s %9s %9s %6s\n' unit seconds instances unrouted drc \
    wc_setup wc_hold bc_setup bc_hold equiv
  for unit in "$@"; do
    summary=$build/$unit/summary.txt
    if [ ! -f "$summary" ]; then
      printf '%-14s %s\n' "$unit" "no result"
      continue
    fi
    awk -v unit="$unit" '
      $1 == "seconds" { seconds = $2 }
      $1 == "instances" { instances = $2 }
      $1 == "unrouted_nets" { unrouted = $2 }
      $1 == "drc_violations" { drc = $2 }
      $2 == "setup" || $2 == "hold" { slack[$1 " " $2] = $4 }
      $1 == "equivalent" { equivalent = $2 }
      END {
        printf "%-14s %8s %10s %6s %4s %9s %9s %9s %9s %6s\n", unit, seconds, instances, unrouted, drc,
          slack["WC setup"], slack["WC hold"], slack["BC setup"], slack["BC hold"],
          equivalent ? equivalent : "no"
      }
    ' "$summary"
  done
} >"$table"
cat "$table"

if [ "${#failed[@]}" -gt 0 ]; then
  echo "pnr: FAILED for ${failed[*]}"
  exit 1
fi
echo "pnr: every unit passed"
