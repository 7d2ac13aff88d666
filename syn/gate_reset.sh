#!/usr/bin/env bash
# Reset from unknown state in Icarus on a synthesized netlist: gate_reset.sh <out> <top> <cells.v>
# The testbench is dv/gate/reset_<top without msl_>.v, and msl_top links the glue and every unit.
# GATE_SYN is the synthesis folder (default build/syn).
set -euo pipefail

out=$1
top=$2
cells=$3
shift 3
units=("$@")
root=$(cd "$(dirname "$0")/.." && pwd)
syn=${GATE_SYN:-$root/build/syn}
bench=$root/dv/gate/reset_${top#msl_}.v
mkdir -p "$out"

[[ -s "$cells" ]] || { echo "gate_reset.sh: no cell models at $cells" >&2; exit 1; }
[[ -f "$bench" ]] || { echo "gate_reset.sh: no testbench $bench for $top" >&2; exit 1; }

if [[ $top == msl_top ]]; then
  names=(msl_top "${units[@]}")
else
  names=("$top")
fi
mapfile -t netlists < <("$root/syn/gate_netlists.sh" "$syn" "$out" "${names[@]}")
[[ ${#netlists[@]} == "${#names[@]}" ]] || { echo "gate reset $top: FAIL (netlist missing)"; exit 1; }

# The combinational cells are written out in place, so that Icarus needs a scope only per flop
mapfile -t netlists < <("$root/syn/gate_flatten.sh" --keep-storage "$cells" "$out/flat" "${netlists[@]}")
[[ ${#netlists[@]} == "${#names[@]}" ]] || { echo "gate reset $top: FAIL (flatten)"; exit 1; }

echo "gate reset $top: compiling, log in $out/reset.log"
/usr/bin/time -f '%e %M' -o "$out/compile.time" iverilog -g2012 -o "$out/reset.vvp" -s "reset_${top#msl_}" \
  "$bench" "${netlists[@]}" "$cells" "$root/dv/gate/asap7_extra.v" > "$out/compile.log" 2>&1 || {
  tail -20 "$out/compile.log"
  echo "gate reset $top: FAIL (compile)"
  exit 1
}
read -r seconds kilobytes < <(tail -1 "$out/compile.time")
echo "gate reset $top: compiled in $seconds s, $((kilobytes / 1024)) MB"
/usr/bin/time -f '%e %M' -o "$out/reset.time" vvp -n "$out/reset.vvp" > "$out/reset.log" 2>&1 || true
read -r seconds kilobytes < <(tail -1 "$out/reset.time")
echo "gate reset $top: ran in $seconds s, $((kilobytes / 1024)) MB"
grep '^RESET' "$out/reset.log" || tail -10 "$out/reset.log"
grep -q '^RESET PASS$' "$out/reset.log" || { echo "gate reset $top: FAIL"; exit 1; }
echo "gate reset $top: PASS"
