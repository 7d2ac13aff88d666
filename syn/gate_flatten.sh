#!/usr/bin/env bash
# Write each netlist with its cells in place: gate_flatten.sh [--keep-storage] <cells.v> <out dir> <netlist>...
# Prints the written files in order. A file is rewritten only when its netlist or the cell models are newer.
# With --keep-storage the flops and latches stay instances of their models.
set -euo pipefail

options=()
if [[ ${1:-} == --keep-storage ]]; then
  options=(--keep-storage)
  shift
fi
cells=$1
out=$2
shift 2
root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$out"

for netlist in "$@"; do
  module=$(sed -nE 's/^module (\w+)\(.*/\1/p' "$netlist" | head -1)
  [[ -n $module ]] || { echo "gate_flatten.sh: no module in $netlist" >&2; exit 1; }
  flat=$out/$module.v
  if [[ ! -s $flat || $netlist -nt $flat || $cells -nt $flat || $root/dv/gate/flatten.py -nt $flat ]]; then
    python3 "$root/dv/gate/flatten.py" "${options[@]}" "$cells" "$netlist" "$flat.new" >&2
    mv "$flat.new" "$flat"
  fi
  echo "$flat"
done
