#!/usr/bin/env bash
# Equivalence of a routed unit with its RTL, by eqcheck
#
# Usage: eqcheck.sh BUILD_DIR FILE_LIST UNIT ROUTED_NETLIST [SUBMODULE..]
# Without submodules the unit is one job. With them, every module of the
# netlist that synthesis or layout built from a submodule (each variant or
# copy of it) is proved against that submodule's RTL, and the unit is proved
# with the submodules as black boxes on both sides, so that the jobs together
# cover the whole unit.
# Macros are compared at their pins. Only a proof passes: a difference, no
# answer within the budget or a job that could not run fails the unit.
# EQ_BUDGET_S is the wall-clock budget of one job, EQ_THREADS its threads.
set -euo pipefail

build=$1
list=$(realpath "$2")
unit=$3
routed=$(realpath "$4")
shift 4
submodules=("$@")
budget=${EQ_BUDGET_S:-1800}
threads=${EQ_THREADS:-4}

for tool in gatesyn eqcheck; do
  command -v $tool >/dev/null || { echo "eqcheck: $tool not found"; exit 1; }
done
: "${FLOW_HOME:?eqcheck: FLOW_HOME is not set}"
for file in "$list" "$routed"; do
  [ -f "$file" ] || { echo "eqcheck: $file not found"; exit 1; }
done
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM

libs=()
for name in asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz fakeram7_2048x39.lib fakeram_256x128.lib; do
  libs+=("$lib_dir/$name")
done

mkdir -p "$build/$unit"
top_work=$(realpath "$build/$unit")
results=$top_work/jobs.txt
: >"$results"

# One proof: JOB GOLDEN_TOP CANDIDATE_TOP CANDIDATE_FILE [reference options..]
prove() {
  local job=$1 golden_top=$2 candidate_top=$3 candidate=$4
  shift 4
  local work=$top_work/$job status=0 start seconds port
  local clocks=()

  # eqcheck refuses inputs in its working folder, so they go one folder below
  rm -rf "$work"
  mkdir -p "$work/in"
  cp "$candidate" "$work/in/net.v"
  cd "$work"

  gatesyn ref --top "$golden_top" $(printf -- '--lib %s ' "${libs[@]}") "$@" -o in/ref.v \
    --findings in/ref.findings -F "$list" >ref.log 2>&1 || status=$?
  if [ "$status" -ne 0 ]; then
    tail -n 20 ref.log
    echo "$job no-reference $status 0" >>"$results"
    echo "eqcheck: $unit/$job FAILED, no reference (exit $status)"
    return 1
  fi

  # Clocks are the clock ports; with two of them the crossings go unchecked
  for port in clk_i clk_pkt_i clk_radio_i; do
    grep -q -E "^\s*input\s+$port\s*;" in/ref.v && clocks+=("'$port'")
  done
  if [ "${#clocks[@]}" -eq 0 ]; then
    echo "$job no-clock - 0" >>"$results"
    echo "eqcheck: $unit/$job FAILED, no clock port in the reference"
    return 1
  fi

  {
    echo "input_paths:"
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"
    echo "  - ['in/net.v', 'in/ref.v.boxes']"
    echo "verilog_design1_top: '$golden_top'"
    echo "verilog_design2_top: '$candidate_top'"
    echo "liberty_files: [$(printf "'%s', " "${libs[@]}" | sed 's/, $//')]"
    echo "mode: replace"
    echo "golden_x: free"
    echo "coarse_cells: true"
    echo "clock: [$(IFS=,; echo "${clocks[*]}" | sed 's/,/, /g')]"
    [ "${#clocks[@]}" -eq 1 ] || echo "control_rule: off"
    echo "budget_wall_s: $budget"
    echo "threads: $threads"
    echo "report_json: 'report.json'"
    echo "log_file: 'eq.log'"
  } >job.yaml

  start=$(date +%s)
  eqcheck --config job.yaml >eq.out 2>&1 || status=$?
  seconds=$(($(date +%s) - start))
  grep -h 'Verdict:' eq.out | sed "s|^|eqcheck: $unit/$job |" || true
  case $status in
    0) echo "$job equivalent 0 $seconds" >>"$results" ;;
    1) echo "$job different 1 $seconds" >>"$results" ;;
    2) echo "$job no-answer 2 $seconds" >>"$results" ;;
    *) echo "$job refused $status $seconds" >>"$results" ;;
  esac
  if [ "$status" -ne 0 ]; then
    echo "eqcheck: $unit/$job FAILED (exit $status) after ${seconds} s, see $work/eq.out"
    return 1
  fi
  echo "eqcheck: $unit/$job equivalent in ${seconds} s"
}

if [ "${#submodules[@]}" -eq 0 ]; then
  prove whole "$unit" "$unit" "$routed" && exit 0
  exit 1
fi

# Modules of the routed netlist, without the escape of names such as m$1
defined=$(sed -n -E 's/^module \\?([^ (]+)[ (].*/\1/p' "$routed")
top_module=$(grep -E "^$unit(__[0-9a-f]+)?$" <<<"$defined" | head -n 1 || true)
[ -n "$top_module" ] || { echo "eqcheck: no module $unit in $routed"; exit 1; }

failed=0
boxes=()
variants_all=()
renames=()
for submodule in "${submodules[@]}"; do
  variants=$(grep -E "^$submodule((__[0-9a-f]+)?(\\\$[0-9]+)?|_[0-9]+)$" <<<"$defined" || true)

  # link_design -hier gives each further place of a module a copy named
  # after that place (bby_src_reduce_u_reduce_q for u_reduce_q)
  for name in $(grep -E "^${submodule}_[A-Za-z]\w*$" <<<"$defined" || true); do
    place=${name#"${submodule}_"}
    if grep -q -E "^\s*$name\s+$place\s*\(" "$routed"; then
      variants=$(printf '%s\n%s' "$variants" "$name" | sed '/^$/d')
    fi
  done
  if [ -z "$variants" ]; then
    echo "$submodule missing - 0" >>"$results"
    echo "eqcheck: $unit FAILED, the netlist holds no module of $submodule"
    failed=1
    continue
  fi
  for variant in $variants; do
    prove "$variant" "$submodule" "$variant" "$routed" || failed=1
    variants_all+=("$variant")
    renames+=("$variant=$submodule")
  done
  boxes+=(--blackbox "$submodule")
done

# Any other module would be left out of every job
for name in $defined; do
  [ "$name" = "$top_module" ] && continue
  case " ${variants_all[*]} " in
    *" $name "*) ;;
    *)
      echo "$name unclaimed - 0" >>"$results"
      echo "eqcheck: $unit FAILED, the module $name of the netlist is no variant of a submodule"
      failed=1
      ;;
  esac
done

# The unit around its submodules: their definitions go, and every variant is
# instantiated under the name of its RTL module, which the reference boxes
glue=$top_work/glue_netlist.v
awk -v names="${renames[*]}" '
  BEGIN {
    n = split(names, list, " ")
    for (i = 1; i <= n; i++) { split(list[i], pair, "="); variant[pair[1]] = 1; rtl[pair[1]] = pair[2] }
  }
  function plain(word) { sub(/^\\/, "", word); return word }
  function base(word) { return rtl[word] }
  $1 == "module" { name = $2; sub(/\(.*/, "", name); skip = plain(name) in variant }
  skip { if ($1 == "endmodule") skip = 0; next }
  plain($1) in variant { sub(/^[ \t]*[^ \t]+/, "  " base(plain($1))) }
  { print }
' "$routed" >"$glue"
prove glue "$unit" "$top_module" "$glue" "${boxes[@]}" || failed=1

cat "$results"
[ "$failed" -eq 0 ] && exit 0
exit 1
