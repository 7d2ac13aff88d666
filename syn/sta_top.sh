#!/usr/bin/env bash
# Link the unit netlists under the glue netlist of msl_top, time it at WC and tabulate the units
set -euo pipefail

syn=$1
orfs=$2
shift 2
units=("$@")
root=$(cd "$(dirname "$0")/.." && pwd)
top=msl_top
dir=$syn/$top

netlist_of() {
  echo "$syn/$1/orfs/results/asap7/$1/base/1_2_yosys.v"
}

# A unit run elaborates the unit with its defaults, so overrides in the top would be lost
for unit in "${units[@]}"; do
  if grep -qE "^\s*$unit\s*#" "$root/rtl/$top.sv"; then
    echo "sta_top.sh: $unit has parameter overrides in $top, which its own run does not apply" >&2
    exit 1
  fi
done

# OpenSTA cannot read parameter values on an instance, and the glue netlist lists them on every
# black box. They are the unit defaults (checked above), so they are dropped.
glue=$(netlist_of $top)
[[ -s "$glue" ]] || { echo "sta_top.sh: no netlist at $glue" >&2; exit 1; }
perl -0pe 's/^(  \w+) #\(\n(?:    \.\w+\([^\n]*\),?\n)+  \) /$1 /mg' "$glue" > "$dir/glue.v"
if grep -q '#(' "$dir/glue.v"; then
  echo "sta_top.sh: parameter values left in $dir/glue.v" >&2
  exit 1
fi

# Every netlist must exist
netlists=("$dir/glue.v")
for unit in "${units[@]}"; do
  netlists+=("$(netlist_of "$unit")")
done
for netlist in "${netlists[@]}"; do
  [[ -s "$netlist" ]] || { echo "sta_top.sh: no netlist at $netlist" >&2; exit 1; }
done

libs=$($orfs print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
[[ -n "$libs" ]] || { echo "sta_top.sh: could not read WC_LIB_FILES" >&2; exit 1; }

export MSL_TOP=$top
export MSL_LIBS=$libs
export MSL_NETLISTS="${netlists[*]}"
export MSL_SDC="$root/syn/constraint.sdc $root/syn/constraint_top.sdc"
export MSL_TIMING_RPT=$dir/timing.rpt
export MSL_PATHS_RPT=$dir/worst_paths.tsv
log=$dir/sta.log
table=$dir/units.tsv
rm -f "$MSL_TIMING_RPT" "$MSL_PATHS_RPT" "$table"

sta -no_splash -exit "$root/syn/sta_top.tcl" > "$log" 2>&1 || {
  tail -20 "$log" >&2
  echo "sta_top.sh: OpenSTA failed for $top" >&2
  exit 1
}

# Link problems, an unread report or a missing unit fail the run
fail() {
  echo "sta_top.sh: $1" >&2
  exit 1
}
if grep -E 'Creating black box|^Error|^ERROR' "$log" >&2; then
  fail "link of $top is incomplete, see $log"
fi
grep -q '^SUMMARY' "$log" || fail "no timing summary in $log"
grep -q 'slack' "$MSL_TIMING_RPT" || fail "no slack in $MSL_TIMING_RPT"
grep -q '^CROSSING' "$log" || fail "no path between instances in $log"
grep -q '^FREE_RUNNING_TOTAL [0-9]' "$log" || fail "no free-running flop count in $log"
bound=$(sed -n 's/^BOUND //p' "$log")
[[ "$bound" =~ ^-?[0-9]+\.[0-9]\ [0-9]+$ ]] || fail "no clock-crossing bound summary in $log"
[[ -s "$MSL_PATHS_RPT" ]] || fail "no worst paths in $MSL_PATHS_RPT"
for unit in "${units[@]}"; do
  grep -q "^INSTANCE [^ ]* $unit " "$log" || fail "$unit is not instantiated in the linked $top"
done

# Yosys cell count and area of one run
stat_of() {
  local stat=$syn/$1/orfs/reports/asap7/$1/base/synth_stat.txt
  [[ -s "$stat" ]] || fail "no synthesis statistics at $stat"
  local cells area
  cells=$(grep -m1 -E '^ +[0-9]+ +[0-9.eE+-]+ +cells$|Number of cells:' "$stat" | grep -oE '[0-9]+' | head -1)
  area=$(grep -m1 -E 'Chip area for (top )?module' "$stat" | grep -oE '[0-9]+(\.[0-9]+)?$')
  [[ -n "$cells" && -n "$area" ]] || fail "could not read cells and area from $stat"
  echo "$cells $area"
}

# Stand-alone worst core-clock slack of one unit
alone_of() {
  local slack
  slack=$(grep -m1 "^SUMMARY $1 clock core_clk" "$syn/$1/sta.log" | sed -n 's/.*worst setup slack \([-0-9.]*\) ps.*/\1/p')
  [[ -n "$slack" ]] || fail "no stand-alone summary in $syn/$1/sta.log"
  echo "$slack"
}

# Flops of one instance on the free-running core clock
free_of() {
  local count
  count=$(sed -n "s/^FREE_RUNNING $1 \([0-9][0-9]*\)\$/\1/p" "$log")
  [[ -n "$count" ]] || fail "no free-running flop count for $1 in $log"
  echo "$count"
}

rows=("unit\tinstance\tcells\tarea_um2\tslack_alone_ps\tslack_in_top_ps\tslack_leaving_ps\tfree_running_flops")
while read -r _ instance module inside leaving; do
  stat=$(stat_of "$module")
  alone=$(alone_of "$module")
  free=$(free_of "$instance")
  rows+=("$module\t$instance\t${stat% *}\t${stat#* }\t$alone\t$inside\t$leaving\t$free")
done < <(grep '^INSTANCE' "$log")
stat=$(stat_of $top)
free=$(free_of $top)
rows+=("glue\t$top\t${stat% *}\t${stat#* }\t-\t-\t-\t$free")
printf "%b\n" "${rows[@]}" > "$table"

column -t -s $'\t' "$table"
grep '^SUMMARY' "$log" | sed 's/^SUMMARY //'
grep '^CROSSING' "$log" | sed 's/^CROSSING /worst path between instances: /'
echo "flops on the free-running core clock: $(sed -n 's/^FREE_RUNNING_TOTAL //p' "$log")"

# Every crossing must meet its one-core-period bound
if [[ "${bound%% *}" == -* || "${bound##* }" != 0 ]]; then
  fail "$top breaks the clock-crossing bound, worst slack ${bound%% *} ps, ${bound##* } failing endpoints"
fi
