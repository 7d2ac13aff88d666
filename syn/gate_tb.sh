#!/usr/bin/env bash
# Run one top-level test with the named units as synthesized netlists: gate_tb.sh <out> <test> <cells.v> <unit>...
# msl_top in the unit list stands for the glue netlist. GATE_SYN is the synthesis folder (default build/syn),
# GATE_PLUSARGS adds plusargs to the run.
set -euo pipefail

out=$1
test=$2
cells=$3
shift 3
units=("$@")
root=$(cd "$(dirname "$0")/.." && pwd)
syn=${GATE_SYN:-$root/build/syn}
mkdir -p "$out"

[[ -s "$cells" ]] || { echo "gate_tb.sh: no cell models at $cells" >&2; exit 1; }
[[ ${#units[@]} -gt 0 ]] || { echo "gate_tb.sh: no unit named" >&2; exit 1; }

mapfile -t netlists < <("$root/syn/gate_netlists.sh" "$syn" "$out" "${units[@]}")
[[ ${#netlists[@]} == "${#units[@]}" ]] || exit 1

# Cells written out in place, because Verilator stalls for hours inlining a few hundred thousand
# instances. GATE_FLATTEN=0 keeps the instances for the power run, which reads its SAIF by cell pin.
flatten=${GATE_FLATTEN:-1}
if [[ $flatten != 0 ]]; then
  mapfile -t netlists < <("$root/syn/gate_flatten.sh" "$cells" "$out/flat" "${netlists[@]}")
  [[ ${#netlists[@]} == "${#units[@]}" ]] || exit 1
fi

# RTL of msl_top without the files of the replaced modules
mapfile -t rtl < <("$root/syn/files.sh" msl_top)
list=$out/sources.f
echo "$root/dv/gate/trace.vlt" > "$list.new"
for file in "${rtl[@]}"; do
  replaced=0
  for unit in "${units[@]}"; do
    if grep -qE "^module $unit\b" "$file"; then
      replaced=1
    fi
  done
  [[ $replaced == 1 ]] || echo "$file" >> "$list.new"
done
for unit in "${units[@]}"; do
  if grep -qE "^module $unit\b" $(grep -v '\.vlt$' "$list.new"); then
    echo "gate_tb.sh: $unit is still defined in the RTL list" >&2
    exit 1
  fi
done
printf '%s\n' "${netlists[@]}" >> "$list.new"
[[ $flatten != 0 ]] || echo "$cells" >> "$list.new"
echo "$root/dv/gate/asap7_extra.v" >> "$list.new"

# The checkers of dv/tb/checkers stay out of a netlist build, but while the glue is RTL we keep
# msl_top_checker with its bind, unless a netlist replaces a unit whose inner signals it reads
if [[ " ${units[*]} " != *" msl_top "* ]]; then
  bind=$out/top_checker_bind.sv
  awk '/^bind msl_top msl_top_checker /,/^\);/' "$root/dv/tb/checkers/msl_checker_binds.sv" > "$bind.new"
  grep -q '^bind msl_top msl_top_checker ' "$bind.new" || { echo "gate_tb.sh: no bind of msl_top_checker" >&2; exit 1; }
  if cmp -s "$bind.new" "$bind"; then
    rm "$bind.new"
  else
    mv "$bind.new" "$bind"
  fi
  inside=
  for unit in "${units[@]}"; do
    instance=$(sed -nE "s/^\s*$unit\s+(u_\w+)\s*\(.*/\1/p" "$root/rtl/msl_top.sv" | head -1)
    if [[ -n $instance ]] && grep -qE "\($instance\.\w" "$bind"; then
      inside=$instance
    fi
  done
  if [[ -n $inside ]]; then
    echo "gate $test: msl_top_checker reads signals inside $inside and is left out"
  else
    printf '%s\n' "$root/dv/tb/checkers/msl_top_checker.sv" "$bind" >> "$list.new"
  fi
fi

# The list is rewritten only when it changes, so that Verilator can skip an identical run
if cmp -s "$list.new" "$list"; then
  rm "$list.new"
else
  mv "$list.new" "$list"
fi

# Only a build that keeps the cell instances writes SAIF, because the power run needs nothing else and
# tracing every net of the whole top doubles the generated code. Coverage is left out, because it would
# count every statement of every cell.
saif=
[[ $flatten != 0 ]] || saif=1
echo "gate $test: building the testbench with ${units[*]} as netlists in $out"
status=0
MSL_TB_SAIF=$saif MSL_TB_COVERAGE=0 MSL_TB_ARGS="${MSL_TB_ARGS:-}" /usr/bin/time -f '%e %M' -o "$out/build.time" \
  "$root/dv/tb/build.sh" "$out" "$list" || status=$?
[[ $status == 0 ]] || { echo "gate $test: FAIL (testbench build)"; exit 1; }
read -r seconds kilobytes < <(tail -1 "$out/build.time")
echo "gate $test: built in $seconds s, largest process $((kilobytes / 1024)) MB"

cd "$out"
echo "gate $test: running, log in $out/$test.log"
# shellcheck disable=SC2086
/usr/bin/time -f '%e %M' -o "$test.time" \
  ./msl_tb +test="$test" +seed=1 +verilator+rand+reset+2 ${GATE_PLUSARGS:-} > "$test.log" 2>&1 || status=$?
read -r seconds kilobytes < <(tail -1 "$test.time")
tail -5 "$test.log"
echo "gate $test: ran in $seconds s, $((kilobytes / 1024)) MB"
if [[ $status != 0 ]] || ! grep -q "^PASS $test" "$test.log"; then
  echo "gate $test: FAIL (exit $status)"
  exit 1
fi
echo "gate $test: PASS"
