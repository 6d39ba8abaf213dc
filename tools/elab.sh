#!/usr/bin/env bash
# Elaboration check of the shipped design with gatesyn lint
set -euo pipefail

build=$1
design_f=$2
macros_f=$3
top=$4

command -v gatesyn >/dev/null || { echo "elab: gatesyn not found"; exit 1; }
mkdir -p "$build"

# File lists hold paths relative to their own folder
expand() {
  local list=$1 dir
  dir=$(dirname "$list")
  sed -e 's://.*$::' -e 's:#.*$::' -e '/^[[:space:]]*$/d' "$list" | while read -r file; do
    case $file in
      +incdir+/*) printf '%s\n' "$file" ;;
      +incdir+*) printf '+incdir+%s/%s\n' "$dir" "${file#+incdir+}" ;;
      *) printf '%s/%s\n' "$dir" "$file" ;;
    esac
  done
}

mapfile -t sources < <(expand "$design_f")
ours=()
while read -r model; do
  ours+=(--ours "$model")
done < <(expand "$macros_f")

log=$build/elab.log
status=0
gatesyn lint --top "$top" --rules chip --no-latches --check-all \
  --lists "$build/" "${ours[@]}" "${sources[@]}" >"$log" 2>&1 || status=$?
cat "$log"
if [ "$status" -ne 0 ]; then
  echo "elab: FAILED (exit $status)"
  exit 1
fi
for list in latch.txt; do
  if [ ! -f "$build/$list" ]; then
    echo "elab: FAILED, $list was not written"
    exit 1
  fi
  if [ -s "$build/$list" ]; then
    echo "elab: FAILED, $list is not empty"
    cat "$build/$list"
    exit 1
  fi
done
echo "elab: passed"
