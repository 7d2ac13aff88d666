#!/usr/bin/env bash
# Run OpenSTA at the WC corner on a unit netlist and print the per-clock summary
set -euo pipefail

unit=$1
dir=$2
orfs=$3
root=$(cd "$(dirname "$0")/.." && pwd)

netlist="$dir/orfs/results/asap7/$unit/base/1_2_yosys.v"
[[ -s "$netlist" ]] || { echo "sta.sh: no netlist at $netlist" >&2; exit 1; }

libs=$($orfs print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
[[ -n "$libs" ]] || { echo "sta.sh: could not read WC_LIB_FILES" >&2; exit 1; }

export MSL_TOP=$unit
export MSL_LIBS=$libs
export MSL_NETLIST=$netlist
export MSL_SDC=$root/syn/constraint.sdc
export MSL_TIMING_RPT=$dir/timing.rpt
export MSL_PATHS_RPT=$dir/worst_paths.tsv
rm -f "$MSL_TIMING_RPT" "$MSL_PATHS_RPT"

sta -no_splash -exit "$root/syn/sta.tcl" > "$dir/sta.log" 2>&1 || {
  tail -20 "$dir/sta.log" >&2
  echo "sta.sh: OpenSTA failed for $unit" >&2
  exit 1
}

# A summary without a readable report counts as a failure
summary=$(grep '^SUMMARY' "$dir/sta.log" || true)
if [[ -z "$summary" ]] || ! grep -q 'slack' "$MSL_TIMING_RPT"; then
  tail -20 "$dir/sta.log" >&2
  echo "sta.sh: no timing report for $unit" >&2
  exit 1
fi
bound=$(sed -n 's/^BOUND //p' "$dir/sta.log")
if ! [[ "$bound" == none || "$bound" =~ ^-?[0-9]+\.[0-9]\ [0-9]+$ ]]; then
  grep '^ERROR' "$dir/sta.log" >&2 || tail -20 "$dir/sta.log" >&2
  echo "sta.sh: no clock-crossing bound summary for $unit" >&2
  exit 1
fi
free=$(sed -n "s/^FREE_RUNNING $unit \([0-9][0-9]*\)\$/\1/p" "$dir/sta.log")
if [[ -z "$free" ]]; then
  grep '^ERROR' "$dir/sta.log" >&2 || tail -20 "$dir/sta.log" >&2
  echo "sta.sh: no free-running flop count for $unit" >&2
  exit 1
fi
# Liberty parser notes are left out, anything about the design or the SDC is shown
grep -E '^(Warning|Error)' "$dir/sta.log" | grep -v '\.lib' | sort | uniq -c | sort -rn | head -5 || true
echo "$summary" | sed 's/^SUMMARY //'
echo "$unit flops on the free-running core clock: $free"

# Every crossing must meet its one-core-period bound
if [[ "$bound" != none && ( "${bound%% *}" == -* || "${bound##* }" != 0 ) ]]; then
  echo "sta.sh: $unit breaks the clock-crossing bound, worst slack ${bound%% *} ps, ${bound##* } failing endpoints" >&2
  exit 1
fi
