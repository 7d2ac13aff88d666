#!/usr/bin/env bash
# Use-case-4 dynamic power from gate-level activity: power.sh <gate dir> <orfs command> <cells.v> <unit>...
# msl_top in the unit list is the glue. POWER_GROUPS splits the units into groups separated by commas,
# each simulated in its own testbench build (<gate dir>/tb_<first unit>). Without it the whole list is one
# build in <gate dir>/tb, shared with make gate-test. Reports go to <gate dir>/power.
set -euo pipefail

out=$1
orfs=$2
cells=$3
shift 3
units=("$@")
root=$(cd "$(dirname "$0")/.." && pwd)
syn=${GATE_SYN:-$root/build/syn}

# Scenario of the gate-level run and the uc4 weights
# The run programs the uc4 times of the test plan (5 on, 44 off and 1 wake block), and the off, wake and
# on windows cover one whole period from Boff, so each window is weighted by its own length in blocks.
window_blocks=${POWER_WINDOW_BLOCKS:-20}
run_args=${POWER_RUN_ARGS:-+enable_block=26 +on_blocks=5 +off_blocks=44 +wake_blocks=1}
read -r weight_on weight_off weight_wake <<< "${POWER_WEIGHTS:-5 44 1}"
floor=${POWER_FLOOR:-99.9}
target=40
windows=(continuous on off wake)

fail() {
  echo "power: FAIL, $1"
  exit 1
}

[[ ${#units[@]} -gt 0 ]] || fail "no unit named"
report=$out/power
mkdir -p "$report"

# Groups
groups=()
if [[ -n ${POWER_GROUPS:-} ]]; then
  IFS=, read -r -a groups <<< "$POWER_GROUPS"
  grouped=" $(echo "${groups[*]}" | xargs) "
  for unit in "${units[@]}"; do
    [[ $grouped == *" $unit "* ]] || fail "$unit is in no group of POWER_GROUPS"
  done
  for unit in $grouped; do
    [[ " ${units[*]} " == *" $unit "* ]] || fail "$unit of POWER_GROUPS is not a named unit"
  done
else
  groups=("${units[*]}")
fi

# Units of the glue that no group simulates as gates
mapfile -t glue < <("$root/syn/gate_netlists.sh" "$syn" "$report" msl_top)
[[ ${#glue[@]} == 1 ]] || fail "no glue netlist"
left_out=()
for unit in $(sed -nE 's/^  (msl_\w+) u_\w+ \($/\1/p' "${glue[0]}" | sort -u); do
  [[ " ${units[*]} " == *" $unit "* ]] || left_out+=("$unit")
done
[[ " ${units[*]} " == *" msl_top "* ]] || left_out+=("msl_top (glue)")

libs="$($orfs print-TC_NLDM_LIB_FILES | sed -n 's/^TC_NLDM_LIB_FILES: //p') \
$($orfs print-ADDITIONAL_LIBS | sed -n 's/^ADDITIONAL_LIBS: //p')"
[[ -n "${libs// /}" ]] || fail "could not read the typical-corner libraries"

tb_of() {
  local first
  read -r first _ <<< "$1"
  if [[ ${#groups[@]} == 1 ]]; then
    echo "$out/tb"
  else
    echo "$out/tb_$first"
  fi
}

# Simulations, POWER_JOBS groups at a time, or with POWER_SIM=0 the windows of the last runs
if [[ ${POWER_SIM:-1} != 0 ]]; then
  running=0
  for group in "${groups[@]}"; do
    read -r -a members <<< "$group"
    tb=$(tb_of "$group")
    mkdir -p "$tb"
    for window in "${windows[@]}"; do
      rm -f "$tb/uc4_$window.saif"
    done
    echo "power: simulating ${members[*]}, log in $tb/power_run.log"
    # OpenSTA reads the activity by cell pin, so the cells stay instances here
    GATE_FLATTEN=0 GATE_PLUSARGS="+saif_blocks=$window_blocks $run_args" \
      "$root/syn/gate_tb.sh" "$tb" uc4_power "$cells" "${members[@]}" > "$tb/power_run.log" 2>&1 &
    running=$((running + 1))
    if [[ $running -ge ${POWER_JOBS:-1} ]]; then
      wait -n || true
      running=$((running - 1))
    fi
  done
  wait || true
fi

: > "$report/power.txt"
: > "$report/windows.txt"
for group in "${groups[@]}"; do
  read -r -a members <<< "$group"
  tb=$(tb_of "$group")
  mapfile -t netlists < <("$root/syn/gate_netlists.sh" "$syn" "$tb" "${members[@]}")
  [[ ${#netlists[@]} == "${#members[@]}" ]] || fail "a netlist of ${members[*]} is missing"
  [[ ! -f $tb/power_run.log ]] || grep -E '^gate uc4_power: (built|ran|PASS|FAIL)' "$tb/power_run.log"
  grep -q '^PASS uc4_power' "$tb/uc4_power.log" || fail "no passing uc4_power run in $tb"
  for window in "${windows[@]}"; do
    saif=$tb/uc4_$window.saif
    [[ -s $saif ]] || fail "no SAIF at $saif"
    line=$(grep "^activity uc4_$window.saif: [1-9][0-9]* ps" "$tb/uc4_power.log") ||
      fail "no length for the $window window in $tb/uc4_power.log"
    echo "$line" >> "$report/windows.txt"
  done
  grep '^uc4 activity window' "$tb/uc4_power.log" | sed "s/^/${members[0]} run: /"
  for window in on off wake; do
    weight=weight_$window
    blocks=$(sed -nE "s/^uc4 activity window $window: blocks ([0-9]+) to ([0-9]+)$/\2 - \1/p" "$tb/uc4_power.log")
    [[ -n $blocks && $((blocks)) == "${!weight}" ]] ||
      fail "the $window window of $tb is not ${!weight} blocks long, so its weight does not match"
  done

  # Designs
  # With the glue, the group is read as msl_top and the units of other groups are black boxes.
  # Without it each unit netlist is read on its own under its instance.
  designs=()
  if [[ " ${members[*]} " == *" msl_top "* ]]; then
    designs+=("msl_top top/msl_top ${netlists[*]}")
  else
    for index in "${!members[@]}"; do
      unit=${members[$index]}
      instance=$(sed -nE "s/^\s*$unit\s+(u_\w+)\s*\(.*/\1/p" "$root/rtl/msl_top.sv" | head -1)
      [[ -n $instance ]] || fail "$unit is not instantiated in rtl/msl_top.sv"
      designs+=("$unit top/msl_top/$instance ${netlists[$index]}")
    done
  fi

  list=""
  for window in "${windows[@]}"; do
    list="$list $window $tb/uc4_$window.saif"
  done
  for design in "${designs[@]}"; do
    read -r top scope files <<< "$design"
    log=$report/sta_$top.log
    mkdir -p "$report/$top"
    status=0
    MSL_POWER_TOP=$top MSL_POWER_SCOPE=$scope MSL_POWER_DIR=$report/$top MSL_LIBS="$libs" MSL_NETLISTS="$files" \
      MSL_POWER_WINDOWS="$list" /usr/bin/time -f '%e %M' -o "$report/sta_$top.time" \
      sta -no_splash -exit "$root/syn/power.tcl" > "$log" 2>&1 || status=$?
    read -r seconds kilobytes < <(tail -1 "$report/sta_$top.time")
    echo "power $top: OpenSTA in $seconds s, $((kilobytes / 1024)) MB"
    if [[ $status != 0 ]] || grep -q '^POWER_ERROR' "$log"; then
      grep '^POWER_ERROR' "$log" || tail -20 "$log"
      fail "OpenSTA on $top, see $log"
    fi
    grep -E '^Error' "$log" && fail "OpenSTA reported an error on $top, see $log"
    while read -r _ instance module; do
      [[ " ${members[*]} " != *" $module "* && $module == msl_* ]] ||
        fail "$instance ($module) is a black box in $top"
    done < <(grep '^POWER_BLACKBOX ' "$log")
    for window in "${windows[@]}"; do
      grep -q "^POWER_WINDOW $window [0-9.eE+-]* [0-9.eE+-]* [0-9.eE+-]* [0-9.eE+-]*$" "$log" ||
        fail "no power of the $window window of $top in $log"
      grep -q "^POWER_PINS $window [0-9]* [1-9][0-9]*$" "$log" ||
        fail "no annotation count of the $window window of $top in $log"
    done
    sed -n "s/^POWER_\(PINS\|WINDOW\) /$top \1 /p" "$log" >> "$report/power.txt"

    # Off window by unit, cell kind and clock domain
    detail=$report/detail_${top}_off.txt
    MSL_POWER_TOP=$top MSL_POWER_SCOPE=$scope MSL_POWER_SAIF=$tb/uc4_off.saif MSL_LIBS="$libs" \
      MSL_NETLISTS="$files" sta -no_splash -exit "$root/syn/power_detail.tcl" > "$report/sta_detail_$top.log" 2>&1 ||
      fail "OpenSTA breakdown of $top, see $report/sta_detail_$top.log"
    grep -E '^Error' "$report/sta_detail_$top.log" && fail "OpenSTA reported an error on $top, see $report/sta_detail_$top.log"
    grep '^DETAIL_' "$report/sta_detail_$top.log" > "$detail"
    grep -q '^DETAIL_KIND ' "$detail" && grep -q '^DETAIL_CLOCK ' "$detail" ||
      fail "no breakdown of the off window of $top in $report/sta_detail_$top.log"
    echo "power $top: off-window breakdown in $detail"
  done
done

# Every run must have put its windows at the same times
if [[ ${#groups[@]} -gt 1 ]]; then
  for window in "${windows[@]}"; do
    count=$(grep "^activity uc4_$window.saif:" "$report/windows.txt" | sort -u | wc -l)
    [[ $count == 1 ]] || fail "the $window window differs between the runs, see $report/windows.txt"
  done
fi

# Annotated share, the powers and their ratio
{
  echo "simulated as gates: ${units[*]}"
  echo "left out (RTL in the simulation, no power figure): ${left_out[*]:-none}"
  [[ ${#left_out[@]} == 0 ]] ||
    echo "power: PARTIAL, the figures below cover only the units simulated as gates, not the whole design"
} | tee "$report/summary.txt"
scope="whole design"
[[ ${#left_out[@]} == 0 ]] || scope="units simulated as gates only"
awk -v floor="$floor" -v target="$target" -v on="$weight_on" -v off="$weight_off" -v wake="$weight_wake" \
  -v scope="$scope" '
  $2 == "PINS" {
    share = 100 * $4 / $5
    printf "%s %s window: %d of %d pins annotated from the simulation (%.2f %%)\n", $1, $3, $4, $5, share
    if (share < floor) low = low " " $1 "/" $3
  }
  $2 == "WINDOW" {
    dynamic[$3] += $4 + $5
    leakage[$3] += $6
    if (!($1 in seen)) { seen[$1] = 1; order[++designs] = $1 }
    part[$1, $3] = $4 + $5
  }
  END {
    if (low != "") {
      printf "power: FAIL, annotated share below %s %% in%s\n", floor, low
      exit 1
    }
    printf "%-16s %12s %12s %12s %12s  (dynamic, mW)\n", "design", "continuous", "on", "off", "wake"
    for (index_ = 1; index_ <= designs; index_++) {
      name = order[index_]
      printf "%-16s %12.4f %12.4f %12.4f %12.4f\n", name, 1e3 * part[name, "continuous"], 1e3 * part[name, "on"],
        1e3 * part[name, "off"], 1e3 * part[name, "wake"]
    }
    printf "%-16s %12.4f %12.4f %12.4f %12.4f\n", "total", 1e3 * dynamic["continuous"], 1e3 * dynamic["on"],
      1e3 * dynamic["off"], 1e3 * dynamic["wake"]
    printf "leakage, continuous window: %.4f mW\n", 1e3 * leakage["continuous"]
    continuous = dynamic["continuous"]
    if (!(continuous > 0)) {
      print "power: FAIL, no continuous dynamic power to compare against"
      exit 1
    }
    duty = (on * dynamic["on"] + off * dynamic["off"] + wake * dynamic["wake"]) / (on + off + wake)
    printf "continuous tracking (%s): dynamic %.4f mW\n", scope, 1e3 * continuous
    printf "duty-cycled tracking (%d on, %d off, %d wake blocks, %s): dynamic %.4f mW\n", on, off, wake, scope,
      1e3 * duty
    ratio = 100 * duty / continuous
    printf "duty-cycled over continuous (%s): %.1f %% (target below %d %%)\n", scope, ratio, target
  }' "$report/power.txt" | tee -a "$report/summary.txt"

# The target holds only for a ratio below it over the whole design
ratio=$(sed -nE 's/^duty-cycled over continuous \(.*\): ([0-9]+\.[0-9]) % \(target below [0-9]+ %\)$/\1/p' \
  "$report/summary.txt")
[[ $(wc -w <<< "$ratio") == 1 ]] || fail "could not read the duty-cycled over continuous ratio in $report/summary.txt"
verdict=()
awk -v ratio="$ratio" -v target="$target" 'BEGIN { exit !(ratio < target) }' ||
  verdict+=("ratio $ratio % is not below $target %")
[[ ${#left_out[@]} == 0 ]] || verdict+=("the figure leaves out ${left_out[*]}")
if [[ ${#verdict[@]} -gt 0 ]]; then
  message=$(printf '%s, ' "${verdict[@]}")
  echo "power: FAIL, ${message%, }" | tee -a "$report/summary.txt"
  exit 1
fi
echo "power: PASS, duty-cycled tracking is $ratio % of continuous over the whole design" | tee -a "$report/summary.txt"
