#!/usr/bin/env bash
# Run one top-level test with the named units as synthesized netlists: gate_tb.sh <out> <test> <cells.v> <unit>...
# msl_top in the unit list stands for the glue netlist
set -euo pipefail

out=$1
test=$2
cells=$3
shift 3
units=("$@")
root=$(cd "$(dirname "$0")/.." && pwd)
syn=$root/build/syn
mkdir -p "$out"

[[ -s "$cells" ]] || { echo "gate_tb.sh: no cell models at $cells" >&2; exit 1; }
[[ ${#units[@]} -gt 0 ]] || { echo "gate_tb.sh: no unit named" >&2; exit 1; }

# Netlists, the glue with the parameter values that sta_top.sh removes
netlists=()
for unit in "${units[@]}"; do
  if [[ $unit == msl_top ]]; then
    netlist=$syn/msl_top/glue.v
  else
    netlist=$syn/$unit/orfs/results/asap7/$unit/base/1_2_yosys.v
  fi
  [[ -s "$netlist" ]] || { echo "gate_tb.sh: no netlist at $netlist" >&2; exit 1; }
  netlists+=("$netlist")
done

# RTL of msl_top without the files of the replaced modules
mapfile -t rtl < <("$root/syn/files.sh" msl_top)
list=$out/sources.f
: > "$list"
for file in "${rtl[@]}"; do
  replaced=0
  for unit in "${units[@]}"; do
    if grep -qE "^module $unit\b" "$file"; then
      replaced=1
    fi
  done
  [[ $replaced == 1 ]] || echo "$file" >> "$list"
done
for unit in "${units[@]}"; do
  if grep -qE "^module $unit\b" $(cat "$list"); then
    echo "gate_tb.sh: $unit is still defined in the RTL list" >&2
    exit 1
  fi
done
printf '%s\n' "${netlists[@]}" "$cells" "$root/dv/gate/asap7_extra.v" >> "$list"

echo "gate $test: building the testbench with ${units[*]} as netlists in $out"
"$root/dv/tb/build.sh" "$out" "$list"

cd "$out"
echo "gate $test: running, log in $out/$test.log"
status=0
./msl_tb +test="$test" +seed=1 +verilator+rand+reset+2 > "$test.log" 2>&1 || status=$?
tail -5 "$test.log"
if [[ $status != 0 ]] || ! grep -q "^PASS $test" "$test.log"; then
  echo "gate $test: FAIL (exit $status)"
  exit 1
fi
echo "gate $test: PASS"
