#!/usr/bin/env bash
# Layout and equivalence check of several units, two at a time, with a table of their results
#
# Usage: pnr_units.sh BUILD_DIR FILE_LIST NETLIST UNIT..
# SPLIT_UNITS names the units that keep their submodules and are proved one
# submodule at a time, PNR_JOBS how many layouts run at once (2), and
# PNR_BUDGET_S and EQ_UNIT_BUDGET_S the wall-clock budgets of one layout and
# of all equivalence jobs of one unit. A unit's check runs beside the next
# layouts. Every unit is laid out and checked even after a failure, and the
# run fails if any row of the table misses.
set -uo pipefail

build=$1
list=$2
netlist=$3
shift 3
[ "$#" -gt 0 ] || { echo "pnr: no units given"; exit 1; }
jobs=${PNR_JOBS:-2}
budget=${PNR_BUDGET_S:-3600}
eq_budget=${EQ_UNIT_BUDGET_S:-5400}
split=" ${SPLIT_UNITS:-} "
tools=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$build"
build=$(realpath "$build")

# Layout, then equivalence of the routed netlist, for one unit. The layout's
# end is marked at once, so that the next layout can start while the check runs.
one_unit() {
  local unit=$1 keep=() submodules=() status=0 start routed
  case $split in *" $unit "*) keep=(-k) ;; esac

  timeout --kill-after=60 "$budget" bash "$tools/pnr.sh" "${keep[@]}" "$build" "$netlist" "$unit" || status=$?
  [ "$status" -ne 124 ] || echo "pnr: $unit FAILED, layout ran over its budget of $budget s"
  echo "layout_exit $status" >"$build/$unit.result"
  touch "$build/$unit.laid"

  routed=$build/$unit/results/asap7/$unit/base/6_final.v
  if [ ! -f "$routed" ]; then
    echo "equivalence_exit none" >>"$build/$unit.result"
    return
  fi
  if [ "${#keep[@]}" -gt 0 ]; then
    mapfile -t submodules < <(sed -n -E 's/^module ([^ (]+)[ (].*/\1/p' "$build/$unit/$unit.v" |
      sed -E 's/(__[0-9a-f]+)?(\$[0-9]+)?$//' | grep -v -x "$unit" | sort -u)
  fi
  status=0
  start=$(date +%s)
  timeout --kill-after=60 "$eq_budget" bash "$tools/eqcheck.sh" "$build/eqcheck" "$list" "$unit" "$routed" \
    "${submodules[@]}" || status=$?
  [ "$status" -ne 124 ] || echo "pnr: $unit FAILED, equivalence ran over its budget of $eq_budget s"
  echo "equivalence_exit $status" >>"$build/$unit.result"
  echo "equivalence_seconds $(($(date +%s) - start))" >>"$build/$unit.result"
}

# Layouts still running among the units started
in_layout() {
  local unit count=0
  for unit in "${started[@]}"; do
    [ -f "$build/$unit.laid" ] || count=$((count + 1))
  done
  echo "$count"
}

for unit in "$@"; do
  rm -rf "$build/$unit.result" "$build/$unit.laid" "$build/eqcheck/$unit"
done
started=()
for unit in "$@"; do
  while [ "$(in_layout)" -ge "$jobs" ]; do
    sleep 10
  done
  echo "pnr: $unit started at $(date +%T)"
  (one_unit "$unit" >"$build/$unit.log" 2>&1; echo "pnr: $unit ended at $(date +%T)") &
  started+=("$unit")
done
wait

# One row a unit; a row passes only with every figure present and met
table=$build/summary.txt
[ "$#" -gt 1 ] || table=$build/$1.summary.txt
{
  printf '%-14s %6s %6s %10s %8s %4s %9s %9s %9s %9s %9s %-12s %s\n' unit pnr_s eq_s instances unrouted drc \
    wc_setup wc_hold bc_setup bc_hold crossing equivalence verdict
  for unit in "$@"; do
    jobs_file=$build/eqcheck/$unit/jobs.txt
    [ -f "$jobs_file" ] || jobs_file=/dev/null
    cat "$build/$unit/summary.txt" "$build/$unit.result" 2>/dev/null |
      awk -v unit="$unit" -v jobs_file="$jobs_file" '
        $1 == "seconds" { pnr = $2 }
        $1 == "instances" { instances = $2 }
        $1 == "unrouted_nets" { unrouted = $2 }
        $1 == "drc_violations" { drc = $2 }
        ($1 == "WC" || $1 == "BC") && ($2 == "setup" || $2 == "hold") { slack[$1 " " $2] = $4 }
        $1 == "crossing" && $4 == "arrival" {
          if (crossing == "" || $9 + 0 < crossing + 0) crossing = $9
          if ($9 + 0 < 0 || $11 + 0 > 0) crossing_failed = 1
        }
        $1 == "layout_exit" { layout = $2 }
        $1 == "equivalence_exit" { equivalence = $2 }
        $1 == "equivalence_seconds" { eq_seconds = $2 }
        END {
          while ((getline line < jobs_file) > 0) {
            split(line, words, " ")
            total++
            if (words[2] == "equivalent") proved++
          }
          ok = (layout == "0" && unrouted == "0" && drc == "0" && equivalence == "0" && total > 0 && proved == total &&
            !crossing_failed)
          split("WC setup,WC hold,BC setup,BC hold", checks, ",")
          for (i = 1; i <= 4; i++) {
            value = slack[checks[i]]
            if (value == "") { slack[checks[i]] = "-"; ok = 0 }
            else if (value != "none" && value + 0 < 0) ok = 0
          }
          printf "%-14s %6s %6s %10s %8s %4s %9s %9s %9s %9s %9s %-12s %s\n", unit,
            pnr == "" ? "-" : pnr, eq_seconds == "" ? "-" : eq_seconds,
            instances == "" ? "-" : instances, unrouted == "" ? "-" : unrouted, drc == "" ? "-" : drc,
            slack["WC setup"], slack["WC hold"], slack["BC setup"], slack["BC hold"], crossing == "" ? "-" : crossing,
            (total > 0 ? proved + 0 "/" total " jobs" : "none"), ok ? "pass" : "FAIL"
        }
      '
  done
} >"$table"
cat "$table"

failed=$(awk 'NR > 1 && $NF != "pass" { printf "%s ", $1 }' "$table")
rows=$(($(wc -l <"$table") - 1))
if [ "$rows" -ne "$#" ]; then
  echo "pnr: FAILED, the table has $rows rows for $# units"
  exit 1
fi
if [ -n "$failed" ]; then
  echo "pnr: FAILED for $failed(logs in $build/UNIT.log)"
  exit 1
fi
echo "pnr: every unit passed"
